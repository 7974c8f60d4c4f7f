#!/usr/bin/python3
"""Check the model's 3780-point transform against numpy.fft on random 12-bit input."""
import os
import subprocess
import sys

import numpy as np

POINTS = 3780
SEEDS = (1, 2, 3)
DOUBLE_LIMIT = 1e-11
SQNR_MIN_DB = 62.0


def run_model(tool, mode, data, workdir, tag):
    source = os.path.join(workdir, f"in_{tag}.txt")
    result = os.path.join(workdir, f"out_{mode}_{tag}.txt")
    with open(source, "w") as f:
        f.write("# re im\n")
        for value in data:
            f.write(f"{int(value.real)} {int(value.imag)}\n")
    done = subprocess.run([tool, "fft", mode, source, result])
    if done.returncode != 0:
        return None
    table = np.loadtxt(result, comments="#", ndmin=2)
    if table.shape != (POINTS, 3):
        print(f"{result}: expected {POINTS} records of re im exponent, got {table.shape}")
        return None
    return (table[:, 0] + 1j * table[:, 1]) * np.exp2(table[:, 2])


def main():
    if len(sys.argv) != 3:
        print("usage: check_fft_numpy.py HFS_SELFTEST WORKDIR")
        return 2
    tool, workdir = sys.argv[1], sys.argv[2]
    os.makedirs(workdir, exist_ok=True)
    failed = 0

    modes = ["double", "bittrue"]
    for seed in SEEDS:
        rng = np.random.default_rng(seed)
        data = rng.integers(-2048, 2048, POINTS) + 1j * rng.integers(-2048, 2048, POINTS)
        reference = np.fft.fft(data)
        for mode in modes:
            spectrum = run_model(tool, mode, data, workdir, seed)
            if spectrum is None:
                print(f"seed {seed} {mode}: model run failed")
                failed += 1
                continue
            error = np.sum(np.abs(spectrum - reference) ** 2)
            power = np.sum(np.abs(reference) ** 2)
            if mode == "double":
                relative = np.sqrt(error / power)
                ok = relative < DOUBLE_LIMIT
                print(f"seed {seed} double: relative error {relative:.3e} (limit {DOUBLE_LIMIT:g})")
            else:
                sqnr = 10 * np.log10(power / error) if error > 0 else 400.0
                ok = sqnr >= SQNR_MIN_DB
                print(f"seed {seed} bittrue: SQNR {sqnr:.2f} dB (at least {SQNR_MIN_DB} dB)")
            failed += not ok

    print("RESULT: PASS" if failed == 0 else "RESULT: FAIL")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
