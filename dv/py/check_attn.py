#!/usr/bin/env python3
import sys
from pathlib import Path

import ml_dtypes
import numpy as np

HEAD_DIM = 128
QUERY_HEADS = 8
LIMIT = 2.0**-7
FORMATS = {0: "BF16", 1: "FP8 E4M3", 2: "INT8"}
# Tokens written by QSCATTER, against float64 of the tokens before quantization, worst head
QUANTIZED_LIMIT = {1: 2 * 2.0**-4 + 2.0**-7, 2: 2 * 2.0**-5 + 2.0**-7}


def bf16_to_float(codes):
    return np.array(codes, dtype=np.uint16).view(ml_dtypes.bfloat16).astype(np.float64)


def f32_to_float(codes):
    return np.array(codes, dtype=np.uint32).view(np.float32).astype(np.float64)


# softmax(q K^T / sqrt(128)) V for every query head, in float64. A token that a row does not
# see scores negative infinity in that row.
def reference(query, keys, values, visible):
    scores = query @ keys.T / np.sqrt(HEAD_DIM)
    scores = np.where(visible, scores, -np.inf)
    scores -= scores.max(axis=1, keepdims=True)
    weights = np.exp(scores)
    weights /= weights.sum(axis=1, keepdims=True)
    return weights @ values


def check(path):
    query, keys, values, output = [], [], [], []
    masks = {}
    header = None
    quantized = False
    for line in path.read_text().split("\n"):
        fields = line.split()
        if not fields:
            continue
        if fields[0] in ("attn", "qattn"):
            quantized = fields[0] == "qattn"
            header = [int(field) for field in fields[1:]]
        elif fields[0] == "m":
            masks[int(fields[1])] = int(fields[2], 16)
        elif fields[0] == "q":
            query.append(int(fields[1], 16))
        elif fields[0] in ("k", "v"):
            scale = bf16_to_float([int(fields[1], 16)])[0]
            row = bf16_to_float([int(field, 16) for field in fields[2:]]) * scale
            (keys if fields[0] == "k" else values).append(row)
        elif fields[0] == "o":
            output.append(int(fields[1], 16))
    context, kv_format, tokens = header
    query = bf16_to_float(query).reshape(QUERY_HEADS, HEAD_DIM)
    visible = np.ones((QUERY_HEADS, tokens), dtype=bool)
    for token, mask in masks.items():
        visible[:, token] = [(mask >> row) & 1 == 1 for row in range(QUERY_HEADS)]
    expected = reference(query, np.array(keys), np.array(values), visible)
    seen = f32_to_float(output).reshape(QUERY_HEADS, HEAD_DIM)
    if quantized:
        limit = QUANTIZED_LIMIT[kv_format]
        error = max(np.linalg.norm(seen[h] - expected[h]) / np.linalg.norm(expected[h])
                    for h in range(QUERY_HEADS))
        kind = "worst head's relative L2 error against the unquantized tokens"
    else:
        limit = LIMIT
        error = np.linalg.norm(seen - expected) / np.linalg.norm(expected)
        kind = "relative L2 error"
    passed = bool(np.isfinite(error) and error < limit)
    masked = f", {len(masks)} masked" if masks else ""
    print(f"{path.name}: context {context}, {FORMATS[kv_format]}, {tokens} tokens{masked}, "
          f"{kind} {error:.3e} (limit {limit:.3e}) {'ok' if passed else 'too large'}")
    return passed


def main():
    paths = [Path(argument) for argument in sys.argv[1:]]
    if not paths:
        print("usage: check_attn.py DUMP...")
        return 2
    failed = [path for path in paths if not check(path)]
    print(f"{'PASS' if not failed else 'FAIL'} attention ({len(paths) - len(failed)} of {len(paths)} within limit)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
