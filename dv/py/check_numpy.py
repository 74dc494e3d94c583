#!/usr/bin/env python3
"""Recompute dumped pooled vectors or optimizer row updates with NumPy and ml-dtypes, bit for bit."""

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


SGD, ADAGRAD = range(2)


def f32(bits):
    return np.uint32(bits).view(np.float32)


def row_bits(fmt, raw, dim):
    width = "<u4" if fmt == FP32 else "<u2"
    return np.frombuffer(raw, dtype=width)[:dim].astype(np.uint32)


def sum_squares(g):
    squares = (g * g).astype(np.float32)
    blocks = -(-len(squares) // 16)
    padded = np.zeros(16 * blocks, dtype=np.float32)
    padded[: len(squares)] = squares
    level = padded.reshape(blocks, 16)
    while level.shape[1] > 1:
        level = (level[:, 0::2] + level[:, 1::2]).astype(np.float32)
    total = level[0, 0]
    for k in range(1, blocks):
        total = np.float32(total + level[k, 0])
    return total


def sr_random(seed, row, dim):
    values = []
    for i in range(dim):
        h = (seed ^ ((row * 0x9E3779B9) & 0xFFFFFFFF) ^ ((i * 0x85EBCA6B) & 0xFFFFFFFF)) & 0xFFFFFFFF
        h = h or 1
        for _ in range(16):
            h = (h >> 1) ^ (0x80200003 if h & 1 else 0)
        values.append(h & 0xFFFF)
    return np.array(values, dtype=np.uint32)


def optim_update(update):
    fmt, dim = update["fmt"], update["dim"]
    lr, eps = f32(update["lr"]), f32(update["eps"])
    g = None
    for weight, vector in update["entries"]:
        term = (np.float32(weight) * vector).astype(np.float32)
        g = term if g is None else (g + term).astype(np.float32)
    if g is None:
        g = np.zeros(dim, dtype=np.float32)
    w = decode_row(fmt, dim, update["old"])
    state = f32(update["old_state"])
    rate = lr
    if update["optimizer"] == ADAGRAD:
        mean = np.float32(sum_squares(g) * (np.float32(1.0) / np.float32(dim)))
        state = np.float32(state + mean)
        rate = np.float32(lr / np.float32(np.sqrt(state) + eps))
    new = (w - (rate * g).astype(np.float32)).astype(np.float32)
    nan = np.isnan(new)
    if fmt == FP32:
        bits = new.view(np.uint32).copy()
        bits[nan] = 0x7FC00000
    elif fmt == FP16:
        bits = new.astype(np.float16).view(np.uint16).astype(np.uint32)
        bits[nan] = 0x7E00
    else:
        x = new.view(np.uint32).astype(np.uint64)
        total = (x & 0x7FFFFFFF) + sr_random(update["seed"], update["row"], dim)
        bits = (((x >> 31) << 15) | ((total >> 16) & 0x7FFF)).astype(np.uint32)
        bits[nan] = 0x7FC0
    state_bits = 0x7FC00000 if np.isnan(state) else int(np.float32(state).view(np.uint32))
    return bits, state_bits


def read_updates(path):
    update = None
    with open(path) as dump:
        for line in dump:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "opt":
                fmt, dim, optimizer = (int(x) for x in fields[1:4])
                lr, eps, seed = (int(x, 16) for x in fields[4:7])
                update = {"fmt": fmt, "dim": dim, "optimizer": optimizer, "lr": lr, "eps": eps, "seed": seed,
                          "row": int(fields[7]), "old_state": int(fields[8], 16), "entries": []}
            elif fields[0] == "entry":
                vector = np.frombuffer(bytes.fromhex(fields[2]), dtype=">u4").astype(np.uint32).view(np.float32)
                update["entries"].append((f32(int(fields[1], 16)), vector))
            elif fields[0] == "old":
                update["old"] = bytes.fromhex(fields[1])
            elif fields[0] == "new":
                update["new"] = bytes.fromhex(fields[1])
            elif fields[0] == "state":
                update["state"] = int(fields[1], 16)
                yield update
                update = None


def check_optim(path):
    checked = failed = 0
    formats = set()
    for update in read_updates(path):
        expected, state = optim_update(update)
        seen = row_bits(update["fmt"], update["new"], update["dim"])
        checked += 1
        formats.add(update["fmt"])
        bad = np.nonzero(seen != expected)[0]
        state_bad = update["optimizer"] == ADAGRAD and update["state"] != state
        if bad.size or state_bad:
            failed += 1
            if failed <= 10:
                where = f"element {bad[0]}: expected 0x{expected[bad[0]]:x}, seen 0x{seen[bad[0]]:x}" if bad.size else \
                    f"state: expected 0x{state:x}, seen 0x{update['state']:x}"
                print(f"update {checked}: format {update['fmt']} dim {update['dim']} optimizer {update['optimizer']} "
                      f"row {update['row']} {where}")
    if checked == 0:
        print("FAIL check_numpy: no row updates in the dump")
        return 1
    if not {FP32, FP16} <= formats:
        print(f"FAIL check_numpy: dump covers only row formats {sorted(formats)}")
        return 1
    print(f"{checked - failed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dump", nargs="?", default="build/dv/numpy_dump.txt")
    parser.add_argument("--optim", action="store_true", help="the dump holds optimizer row updates")
    args = parser.parse_args()
    np.seterr(all="ignore")
    if args.optim:
        return check_optim(args.dump)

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
