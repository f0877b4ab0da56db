#!/usr/bin/env python3
"""Writes the test weight sets of the three shipped builds into dv/tests/cases/."""

import argparse
import pathlib
import zlib

import numpy as np

BUILDS = {
    "default": (8, 32, 6, 101),
    "small": (1, 16, 4, 102),
    "large": (8, 32, 8, 103),
}

N_FEAT = 8
TAPS = 3
MAC_N = 256
ROW_BYTES = 64
CALIBRATION_EVALS = 768
CHECK_EVALS = 160
CHECK_CAVITIES = 2

# Normalization, one (offset, scale, shift) per feature and the same for every
# cavity. The offsets sit on the steady levels that gq_cli --raw measured on an
# envelope quench record, and each shift maps the observed spread onto INT8.
NORM = [
    (19000, 1, 3),        # mean A
    (0, 1, 6),            # mean phi
    (150000000, 1, 22),   # mean Pf
    (150000000, 1, 22),   # mean Pr
    (0, 1, 16),           # mean Pd
    (0, 4, 0),            # mean D
    (0, 1, 0),            # phi change
    (10240000, 1, 18),    # peak Pd
]

# KF = KR = 1/32 and KU = ku / 32 in u12.20 put Pd in units of 32 counts of
# power, as the envelope model's calibration files do. ku = 5000 is a typical
# envelope cavity, and testbenches that run an envelope record write its own
# values and recompute the digest.
CAL = (32768, 32768, 5000 * 32768, 0)
BACKSTOP = (256000000, 600, 0x7FFFFFFF)
TRIP_HI = 100
TRIP_LO = 80
PERSIST = 4

# target spread of every requantized output, in LSB of INT8
TARGET_SPREAD = 40.0
HEAD_SPREAD = 15.0


def rhe(values, shift):
    """Round half to even of values / 2^shift, on int64 arrays."""
    values = np.asarray(values, dtype=np.int64)
    shift = np.asarray(shift, dtype=np.int64)
    quotient = values >> shift
    remainder = values - (quotient << shift)
    half = np.where(shift > 0, np.left_shift(np.int64(1), np.maximum(shift - 1, 0)), 0)
    up = (shift > 0) & ((remainder > half) | ((remainder == half) & ((quotient & 1) == 1)))
    return quotient + up


def requant(acc, bias, mult, shift, relu):
    total = np.clip(acc + bias, -(2**31), 2**31 - 1)
    # the product is exact because |total * mult| < 2^62
    y = np.clip(rhe(total * mult, shift), -128, 127)
    return np.maximum(y, 0) if relu else y


class Network:
    def __init__(self, n_ch, n_layers):
        self.n_ch = n_ch
        self.n_layers = n_layers
        self.inputs = [N_FEAT] + [n_ch] * (n_layers - 1)
        self.w = []
        self.bias = []
        self.mult = []
        self.shift = []
        self.head = None
        self.head_bias = 0
        self.head_mult = 0
        self.head_shift = 0

    def layer_acc(self, layer, x):
        """Accumulators of one layer over a sequence x[t, cavity, channel]."""
        dilation = 1 << layer
        steps = x.shape[0]
        padded = np.concatenate([np.zeros((2 * dilation,) + x.shape[1:], dtype=np.int64), x])
        taps = [padded[2 * dilation - tap * dilation : 2 * dilation - tap * dilation + steps] for tap in range(TAPS)]
        vector = np.concatenate(taps, axis=2)
        return vector @ self.w[layer].T.astype(np.int64)

    def run(self, features):
        x = features.astype(np.int64)
        for layer in range(self.n_layers):
            acc = self.layer_acc(layer, x)
            x = requant(acc, self.bias[layer], self.mult[layer], self.shift[layer], True)
        acc = x @ self.head.astype(np.int64)
        return requant(acc, self.head_bias, self.head_mult, self.head_shift, False)


def scale_to_fixed(scale):
    """Multiplier in [2^30, 2^31) and shift with mult / 2^shift = scale."""
    shift = np.clip(np.floor(30.0 - np.log2(scale)).astype(np.int64), 0, 63)
    mult = np.clip(np.round(scale * np.exp2(shift)), 1, 2**31 - 1).astype(np.int64)
    return mult, shift


def synthetic_features(rng, steps, cavities):
    """Slow walks around zero with noise and occasional steps, like the
    normalized features of a steady record with some excursions."""
    walk = np.zeros((steps, cavities, N_FEAT))
    level = rng.normal(0.0, 10.0, size=(cavities, N_FEAT))
    for t in range(steps):
        if rng.random() < 0.02:
            level = rng.normal(0.0, 30.0, size=(cavities, N_FEAT))
        walk[t] = level + rng.normal(0.0, 6.0, size=(cavities, N_FEAT))
    return np.clip(np.round(walk), -128, 127).astype(np.int64)


def make_network(rng, n_ch, n_layers):
    network = Network(n_ch, n_layers)
    x = synthetic_features(rng, CALIBRATION_EVALS, 8)
    for layer in range(n_layers):
        fan_in = TAPS * network.inputs[layer]
        network.w.append(np.clip(np.round(rng.normal(0.0, 24.0, size=(n_ch, fan_in))), -127, 127).astype(np.int64))
        acc = network.layer_acc(layer, x).reshape(-1, n_ch)
        mean = acc.mean(axis=0)
        spread = np.maximum(acc.std(axis=0), 1.0)
        # about 40 % of the outputs are cut by the ReLU
        bias = np.round(-mean + 0.25 * spread).astype(np.int64)
        mult, shift = scale_to_fixed(TARGET_SPREAD / spread)
        network.bias.append(bias)
        network.mult.append(mult)
        network.shift.append(shift)
        x = requant(network.layer_acc(layer, x), bias, mult, shift, True)

    network.head = np.clip(np.round(rng.normal(0.0, 24.0, size=n_ch)), -127, 127).astype(np.int64)
    acc = x @ network.head
    network.head_bias = int(np.round(-acc.mean()))
    mult, shift = scale_to_fixed(np.array([HEAD_SPREAD / max(acc.std(), 1.0)]))
    network.head_mult = int(mult[0])
    network.head_shift = int(shift[0])
    return network


def image_rows(n_ch, n_layers):
    lanes = MAC_N // n_ch
    bias_rows = -(-4 * n_ch // ROW_BYTES)
    rows = 0
    for layer in range(n_layers):
        inputs = N_FEAT if layer == 0 else n_ch
        rows += 4 * -(-TAPS * inputs // lanes) + 2 * bias_rows + 1
    return rows + 1


def build_image(network):
    n_ch = network.n_ch
    lanes = MAC_N // n_ch
    bias_rows = -(-4 * n_ch // ROW_BYTES)
    image = bytearray(image_rows(n_ch, network.n_layers) * ROW_BYTES)
    row = 0
    for layer in range(network.n_layers):
        fan_in = TAPS * network.inputs[layer]
        slices = -(-fan_in // lanes)
        for slice_index in range(slices):
            base = (row + 4 * slice_index) * ROW_BYTES
            for output in range(n_ch):
                for lane in range(lanes):
                    k = slice_index * lanes + lane
                    if k < fan_in:
                        image[base + output * lanes + lane] = int(network.w[layer][output, k]) & 0xFF
        row += 4 * slices
        for part, values in enumerate((network.bias[layer], network.mult[layer])):
            base = (row + part * bias_rows) * ROW_BYTES
            for output in range(n_ch):
                image[base + 4 * output : base + 4 * output + 4] = int(values[output]).to_bytes(4, "little", signed=True)
        base = (row + 2 * bias_rows) * ROW_BYTES
        for output in range(n_ch):
            image[base + output] = int(network.shift[layer][output])
        row += 2 * bias_rows + 1
    base = row * ROW_BYTES
    for output in range(n_ch):
        image[base + output] = int(network.head[output]) & 0xFF
    image[base + 32 : base + 36] = network.head_bias.to_bytes(4, "little", signed=True)
    image[base + 36 : base + 40] = network.head_mult.to_bytes(4, "little", signed=True)
    image[base + 40] = network.head_shift
    return image


def calibration_registers(n_cav):
    """Protected calibration registers in digest order, as (address, value)."""
    registers = []
    for cav in range(n_cav):
        for feature, (offset, scale, shift) in enumerate(NORM):
            registers.append((0x400 + 64 * cav + 8 * feature, offset & 0xFFFFFFFF))
            registers.append((0x404 + 64 * cav + 8 * feature, (shift << 16) | (scale & 0xFFFF)))
    for cav in range(n_cav):
        for index, value in enumerate(CAL):
            registers.append((0x800 + 16 * cav + 4 * index, value))
    for cav in range(n_cav):
        for index, value in enumerate(BACKSTOP):
            registers.append((0x880 + 16 * cav + 4 * index, value & 0xFFFFFFFF))
    registers += [(0x038, TRIP_HI & 0xFF), (0x03C, TRIP_LO & 0xFF), (0x040, PERSIST)]
    return registers


def digest(image, registers):
    data = bytes(image) + b"".join(value.to_bytes(4, "little") for _, value in registers)
    return zlib.crc32(data) & 0xFFFFFFFF


def write_build(directory, name, n_cav, n_ch, n_layers, seed):
    rng = np.random.default_rng(seed)
    network = make_network(rng, n_ch, n_layers)
    image = build_image(network)
    registers = calibration_registers(n_cav)
    value = digest(image, registers)
    header = f"# generated by dv/model/gen_weights.py with seed {seed} for build {name} ({n_cav}/{n_ch}/{n_layers})\n"

    with open(directory / f"weights_{name}.txt", "w") as out:
        out.write(header)
        for row in range(len(image) // ROW_BYTES):
            for half in range(2):
                word = image[row * ROW_BYTES + 32 * half : row * ROW_BYTES + 32 * half + 32]
                out.write(f"{row} {half} {word[::-1].hex()}\n")

    with open(directory / f"weights_{name}.regs", "w") as out:
        out.write(header)
        for address, register in registers:
            out.write(f"{address:03x} {register:08x}\n")
        out.write(f"024 {value:08x}\n")

    # features and the scores of this independent integer network, for the
    # model's self-test
    features = synthetic_features(rng, CHECK_EVALS, CHECK_CAVITIES)
    scores = network.run(features)
    with open(directory / f"weights_{name}.check", "w") as out:
        out.write(header)
        for t in range(CHECK_EVALS):
            fields = []
            for cav in range(CHECK_CAVITIES):
                packed = 0
                for j in range(N_FEAT):
                    packed |= (int(features[t, cav, j]) & 0xFF) << (8 * j)
                fields.append(f"{packed:016x} {int(scores[t, cav])}")
            out.write(f"{t} {' '.join(fields)}\n")
    return value


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="dv/tests/cases", help="output directory")
    arguments = parser.parse_args()
    directory = pathlib.Path(arguments.out)
    directory.mkdir(parents=True, exist_ok=True)
    for name, (n_cav, n_ch, n_layers, seed) in BUILDS.items():
        value = write_build(directory, name, n_cav, n_ch, n_layers, seed)
        print(f"{name}: {image_rows(n_ch, n_layers)} rows, digest 0x{value:08x}")


if __name__ == "__main__":
    main()
