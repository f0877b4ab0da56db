#!/usr/bin/env python3
"""float64 model of the network, compared against the scores of gq_cli."""

import argparse
import sys

import numpy as np

BUILDS = {
    "default": (8, 32, 6),
    "small": (1, 16, 4),
    "large": (8, 32, 8),
    "c3_16_8": (3, 16, 8),
    "c5_32_5": (5, 32, 5),
    "c2_16_7": (2, 16, 7),
    "c8_16_6": (8, 16, 6),
    "c4_32_4": (4, 32, 4),
    "c6_16_5": (6, 16, 5),
    "c7_32_7": (7, 32, 7),
}
N_FEAT = 8
TAPS = 3
MAC_N = 256
ROW_BYTES = 64
TOLERANCE = 2
REQUIRED_FRACTION = 0.99


def read_image(path):
    image = bytearray(512 * ROW_BYTES)
    with open(path) as source:
        for line in source:
            if line.startswith("#") or not line.strip():
                continue
            row, half, digits = line.split()
            word = bytes.fromhex(digits)[::-1]
            base = int(row) * ROW_BYTES + 32 * int(half)
            image[base : base + 32] = word
    return image


def parse_image(image, n_ch, n_layers):
    """Weights, biases, multipliers and shifts of every layer, and the head."""
    lanes = MAC_N // n_ch
    bias_rows = -(-4 * n_ch // ROW_BYTES)
    layers = []
    row = 0
    for layer in range(n_layers):
        fan_in = TAPS * (N_FEAT if layer == 0 else n_ch)
        slices = -(-fan_in // lanes)
        weights = np.zeros((n_ch, fan_in), dtype=np.int64)
        for slice_index in range(slices):
            block = np.frombuffer(image, dtype=np.int8, count=256, offset=(row + 4 * slice_index) * ROW_BYTES)
            block = block.reshape(n_ch, lanes)
            for lane in range(lanes):
                k = slice_index * lanes + lane
                if k < fan_in:
                    weights[:, k] = block[:, lane]
        row += 4 * slices
        bias = np.frombuffer(image, dtype="<i4", count=n_ch, offset=row * ROW_BYTES).astype(np.int64)
        mult = np.frombuffer(image, dtype="<i4", count=n_ch, offset=(row + bias_rows) * ROW_BYTES).astype(np.int64)
        shift = np.frombuffer(image, dtype=np.uint8, count=n_ch, offset=(row + 2 * bias_rows) * ROW_BYTES) & 63
        layers.append((weights, bias, mult, shift.astype(np.int64)))
        row += 2 * bias_rows + 1
    base = row * ROW_BYTES
    head = np.frombuffer(image, dtype=np.int8, count=n_ch, offset=base).astype(np.int64)
    head_bias = int.from_bytes(image[base + 32 : base + 36], "little", signed=True)
    head_mult = int.from_bytes(image[base + 36 : base + 40], "little", signed=True)
    head_shift = image[base + 40] & 63
    return layers, (head, head_bias, head_mult, head_shift)


def read_cli(path, n_cav):
    """Scores [t, cav], features [t, cav, j] and the record's cavity count of
    gq_cli output."""
    scores = []
    features = []
    cavities = n_cav
    for line in open(path):
        if line.startswith("# cavities "):
            cavities = min(int(line.split()[2]), n_cav)
        if not line.startswith("E "):
            continue
        fields = line.split()
        scores.append([int(value) for value in fields[3 : 3 + n_cav]])
        packed = [int(value, 16) for value in fields[3 + n_cav : 3 + 2 * n_cav]]
        features.append([[((value >> (8 * j)) & 0xFF) for j in range(N_FEAT)] for value in packed])
    features = np.array(features, dtype=np.int64)
    features = np.where(features >= 128, features - 256, features)
    return np.array(scores, dtype=np.int64), features, cavities


def dilated_vector(x, layer):
    """v = x[t] || x[t-d] || x[t-2d] with zeros before the first evaluation."""
    dilation = 1 << layer
    steps = x.shape[0]
    padded = np.concatenate([np.zeros((2 * dilation,) + x.shape[1:], dtype=x.dtype), x])
    taps = [padded[2 * dilation - tap * dilation : 2 * dilation - tap * dilation + steps] for tap in range(TAPS)]
    return np.concatenate(taps, axis=2)


def float_scores(features, layers, head):
    """Every layer in float64 at the scale mult / 2^shift, clamped to the INT8
    range as the hardware saturates, and never rounded."""
    x = features.astype(np.float64)
    for layer, (weights, bias, mult, shift) in enumerate(layers):
        acc = dilated_vector(x, layer) @ weights.T.astype(np.float64)
        total = np.clip(acc + bias, -(2.0**31), 2.0**31 - 1)
        x = np.clip(total * (mult / np.exp2(shift)), 0.0, 127.0)
    weights, bias, mult, shift = head
    total = np.clip(x @ weights.astype(np.float64) + bias, -(2.0**31), 2.0**31 - 1)
    return np.clip(total * (mult / 2.0**shift), -128.0, 127.0)


def check(path, layers, head, n_cav, listed):
    """Fraction of ticks of one gq_cli output within the tolerance on every
    cavity of the record, or None when it holds no evaluation."""
    scores, features, cavities = read_cli(path, n_cav)
    if scores.size == 0:
        print(f"{path}: no evaluations")
        return None
    reference = float_scores(features, layers, head)[:, :cavities]
    difference = np.abs(scores[:, :cavities] - reference)
    tick_ok = (difference <= TOLERANCE).all(axis=1)
    fraction = tick_ok.mean()
    print(f"{path}: ticks {len(tick_ok)}, cavities {cavities}, within {TOLERANCE} LSB on every cavity "
          f"{fraction:.5f}, largest difference {difference.max():.3f} LSB, mean {difference.mean():.4f} LSB")
    misses = np.flatnonzero(~tick_ok)
    for t in misses[:listed]:
        cav = int(np.argmax(difference[t]))
        print(f"miss: evaluation {t} cavity {cav} score {scores[t, cav]} float {reference[t, cav]:.3f}")
    if len(misses) > listed:
        print(f"miss: {len(misses) - listed} more")
    return fraction


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="default", choices=BUILDS)
    parser.add_argument("--weights", required=True, help="weight image text file")
    parser.add_argument("--list", type=int, default=20, help="misses to list per record")
    parser.add_argument("cli_output", nargs="+", help="outputs of gq_cli for the same weights, one per record")
    arguments = parser.parse_args()

    n_cav, n_ch, n_layers = BUILDS[arguments.build]
    layers, head = parse_image(read_image(arguments.weights), n_ch, n_layers)
    failed = 0
    worst = 1.0
    for path in arguments.cli_output:
        fraction = check(path, layers, head, n_cav, arguments.list)
        if fraction is None or fraction < REQUIRED_FRACTION:
            failed += 1
        else:
            worst = min(worst, fraction)
    if failed:
        print(f"FAIL float_model {arguments.build}: {failed} of {len(arguments.cli_output)} records below "
              f"{REQUIRED_FRACTION:.0%} of ticks within {TOLERANCE} LSB, or empty")
        return 1
    print(f"PASS float_model {arguments.build}: {len(arguments.cli_output)} records, worst {worst:.5f} of ticks "
          f"within {TOLERANCE} LSB")
    return 0


if __name__ == "__main__":
    sys.exit(main())
