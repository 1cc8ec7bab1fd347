#!/usr/bin/env python3

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "py"))
from ref_layer import LayerConfig, loss_and_grads, normalized_error  # noqa: E402

TARGET = 2.0 ** -7

# hardware name: reference name, transposed
NAMES = {
    "ln1_gamma": ("gamma1", False), "ln1_beta": ("beta1", False),
    "q_a": ("Aq", False), "q_b": ("Bq", True), "k_a": ("Ak", False), "k_b": ("Bk", True),
    "v_a": ("Av", False), "v_b": ("Bv", True), "o_a": ("Ao", False), "o_b": ("Bo", True),
    "ln2_gamma": ("gamma2", False), "ln2_beta": ("beta2", False),
    "f1_a": ("A1", False), "f1_b": ("B1", True), "f2_a": ("A2", False), "f2_b": ("B2", True),
}
FROZEN = {"wq": "Wq", "wk": "Wk", "wv": "Wv", "wo": "Wo", "w1": "W1", "w2": "W2"}


def read_pairs(path):
    pairs = {}
    with open(path) as f:
        for line in f:
            fields = line.split()
            if fields:
                pairs.setdefault(fields[0], []).append(fields[1:])
    return pairs


def load_case(case_dir):
    manifest = {k: v[0] for k, v in read_pairs(os.path.join(case_dir, "case.txt")).items()}
    number = lambda key: int(manifest[key][0])  # noqa: E731
    t, d, heads, ffn, rank = (number(k) for k in ("t", "d", "heads", "ffn", "rank"))
    params = {}
    for name, ref in FROZEN.items():
        q = np.load(os.path.join(case_dir, name + ".npy")).astype(np.float64)
        m, k = (int(v) for v in manifest["scale_" + name])
        params[ref] = q * m * 2.0 ** -k
    for name, (ref, transposed) in NAMES.items():
        value = np.load(os.path.join(case_dir, name + ".npy")).astype(np.float64)
        value *= 2.0 ** -number("frac_" + name)
        params[ref] = value.T if transposed else value
    seq = np.load(os.path.join(case_dir, "sequences.npy")).astype(np.float64)
    seq *= 2.0 ** -number("x_frac")
    return (t, d, heads, ffn, rank), params, seq


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--hw", required=True, help="folder with grad_meta.txt and grad_*.npy")
    args = parser.parse_args()

    meta = read_pairs(os.path.join(args.hw, "grad_meta.txt"))
    case_dir = meta["case"][0][0]
    (t, d, heads, ffn, rank), params, seq = load_case(case_dir)
    config = LayerConfig(tokens=t, width=d, heads=heads, head_dim=d // heads, ff_width=ffn, rank=rank,
                         eps=float(meta["eps"][0][0]), gelu="erf")
    k = float(meta["loss_scale"][0][0])

    # The step minimizes (k / 2) * sum (y - t)^2 per micro-batch and the
    # reference the mean of (y - t)^2, so the reference gradient is scaled by
    # k * t * d / 2 and summed over the micro-batches of the step.
    ref = {name: 0.0 for name in NAMES}
    loss_ref = 0.0
    mask = np.ones(t, dtype=bool)
    for index in (int(v) for v in meta["sequences"][0]):
        x, target = seq[index, :t], seq[index, 1:]
        loss, grads = loss_and_grads(params, x, config, target, mask)
        factor = k * t * d / 2.0
        loss_ref += loss * t * d
        for name, (name_ref, transposed) in NAMES.items():
            g = grads[name_ref].T if transposed else grads[name_ref]
            ref[name] = ref[name] + factor * g

    hw = {}
    for name in NAMES:
        hw[name] = np.load(os.path.join(args.hw, "grad_" + name + ".npy")).reshape(np.shape(ref[name]))
    errors = normalized_error(hw, ref, list(NAMES))

    loss_hw = float(meta["loss"][0][0])
    loss_error = abs(loss_hw - loss_ref) / loss_ref
    print(f"loss: hardware {loss_hw:.3f}, reference {loss_ref:.3f}, relative difference {loss_error:.2e}")
    print(f"{'tensor':12} {'normalized error':>18} {'log2':>7}  target 2^-7")
    failed = []
    for name in NAMES:
        error = errors[name]
        ok = error <= TARGET
        print(f"{name:12} {error:18.3e} {np.log2(error) if error > 0 else -99:7.2f}  {'PASS' if ok else 'FAIL'}")
        if not ok:
            failed.append(name)
    if not loss_error <= TARGET:
        failed.append("loss")
    worst = max(errors, key=errors.get)
    print(f"worst: {worst} at {errors[worst]:.3e} (2^{np.log2(errors[worst]):.2f})")
    if failed:
        print("FAIL gradient check: " + ", ".join(failed) + " over 2^-7")
        print("0 passed, 1 failed")
        return 1
    print("PASS gradient check: every trainable tensor within 2^-7")
    print("1 passed, 0 failed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
