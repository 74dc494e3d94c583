#!/usr/bin/env python3
"""Recompute dumped pooled vectors with NumPy and ml-dtypes and compare them bit for bit."""

import argparse
import sys

import ml_dtypes
import numpy as np

FP32, BF16, FP16, INT8, INT4 = range(5)
SUM, MEAN, MAX, WSUM = range(4)
OUT_FP32, OUT_BF16, OUT_FP16 = range(3)


def decode_row(fmt, dim, raw):
    if fmt == FP32:
        return np.frombuffer(raw[: 4 * dim], dtype="<f4").astype(np.float32)
    if fmt == BF16:
        return np.frombuffer(raw[: 2 * dim], dtype="<u2").view(ml_dtypes.bfloat16).astype(np.float32)
    if fmt == FP16:
        return np.frombuffer(raw[: 2 * dim], dtype="<f2").astype(np.float32)
    if fmt == INT8:
        q = np.frombuffer(raw[:dim], dtype=np.int8).astype(np.float32)
        tail = raw[dim : dim + 4]
    else:
        packed = np.frombuffer(raw[: dim // 2], dtype=np.uint8)
        nibbles = np.empty(dim, dtype=np.int16)
        nibbles[0::2] = packed & 0xF
        nibbles[1::2] = packed >> 4
        q = np.where(nibbles >= 8, nibbles - 16, nibbles).astype(np.float32)
        tail = raw[dim // 2 : dim // 2 + 4]
    scale, bias = np.frombuffer(tail, dtype="<f2").astype(np.float32)
    return q * scale + bias


def ieee_max(a, b):
    result = np.maximum(a, b)
    zeros = (a == 0) & (b == 0)
    result = np.where(zeros, np.where(np.signbit(a) & np.signbit(b), np.float32(-0.0), np.float32(0.0)), result)
    return np.where(np.isnan(a) | np.isnan(b), np.float32(np.nan), result).astype(np.float32)


def pool(mode, rows, weights, dim):
    if not rows:
        return np.zeros(dim, dtype=np.float32)
    terms = []
    for row, weight in zip(rows, weights):
        if row is None:
            terms.append(np.zeros(dim, dtype=np.float32))
        elif mode == WSUM:
            terms.append((np.float32(weight) * row).astype(np.float32))
        else:
            terms.append(row)
    acc = terms[0].copy()
    for term in terms[1:]:
        acc = ieee_max(acc, term) if mode == MAX else (acc + term).astype(np.float32)
    if mode == MEAN:
        acc = (acc * (np.float32(1.0) / np.float32(len(terms)))).astype(np.float32)
    return acc


def to_output(acc, out_fmt):
    nan = np.isnan(acc)
    if out_fmt == OUT_FP32:
        bits = acc.view(np.uint32).copy()
        bits[nan] = 0x7FC00000
    elif out_fmt == OUT_BF16:
        bits = acc.astype(ml_dtypes.bfloat16).view(np.uint16).astype(np.uint32)
        bits[nan] = 0x7FC0
    else:
        bits = acc.astype(np.float16).view(np.uint16).astype(np.uint32)
        bits[nan] = 0x7E00
    return bits


def read_bags(path):
    bag = None
    with open(path) as dump:
        for line in dump:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "bag":
                fmt, dim, mode, out_fmt, policy, count = (int(x) for x in fields[1:7])
                bag = {"fmt": fmt, "dim": dim, "mode": mode, "out": out_fmt, "rows": [], "weights": []}
            elif fields[0] == "row":
                bag["weights"].append(np.uint32(int(fields[1], 16)).view(np.float32))
                bag["rows"].append(decode_row(bag["fmt"], bag["dim"], bytes.fromhex(fields[2])))
            elif fields[0] == "zero":
                bag["weights"].append(np.uint32(int(fields[1], 16)).view(np.float32))
                bag["rows"].append(None)
            elif fields[0] == "out":
                bag["seen"] = bytes.fromhex(fields[1])
                yield bag
                bag = None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dump", nargs="?", default="build/dv/numpy_dump.txt")
    args = parser.parse_args()
    np.seterr(all="ignore")

    checked = failed = 0
    formats = set()
    for bag in read_bags(args.dump):
        expected = to_output(pool(bag["mode"], bag["rows"], bag["weights"], bag["dim"]), bag["out"])
        width = "<u4" if bag["out"] == OUT_FP32 else "<u2"
        seen = np.frombuffer(bag["seen"], dtype=width).astype(np.uint32)
        checked += 1
        formats.add(bag["fmt"])
        bad = np.nonzero(seen != expected)[0]
        if bad.size:
            failed += 1
            i = bad[0]
            if failed <= 10:
                print(f"bag {checked}: format {bag['fmt']} dim {bag['dim']} mode {bag['mode']} out {bag['out']} "
                      f"element {i}: expected 0x{expected[i]:x}, seen 0x{seen[i]:x}")
    if checked == 0:
        print("FAIL check_numpy: no vectors in the dump")
        return 1
    if len(formats) < 5:
        print(f"FAIL check_numpy: dump covers only row formats {sorted(formats)}")
        return 1
    print(f"{checked - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
