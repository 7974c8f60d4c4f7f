#!/usr/bin/python3
"""numpy.fft against the reference model's bit-true transform of 12-bit input."""

import os
import subprocess
import sys

import numpy as np

from check_fft import POINTS, SQNR_MIN_DB, sqnr_db

NAME = "test-fft_model_numpy"


def inputs():
    for seed in range(11, 16):
        rng = np.random.default_rng(seed)
        yield f"random seed {seed}", rng.integers(-2048, 2048, POINTS) + 1j * rng.integers(
            -2048, 2048, POINTS)
    impulse = np.zeros(POINTS, complex)
    impulse[1234] = 2047 - 2047j
    yield "impulse at 1234", impulse
    n = np.arange(POINTS)
    yield "tone at bin 17", np.round(2047 * np.exp(2j * np.pi * 17 * n / POINTS))


def main():
    if len(sys.argv) != 3:
        print("usage: check_model_numpy.py HFS_SELFTEST WORKDIR")
        return 2
    tool, workdir = sys.argv[1], sys.argv[2]
    os.makedirs(workdir, exist_ok=True)
    failures = []
    for index, (label, data) in enumerate(inputs()):
        source = os.path.join(workdir, f"in_{index}.txt")
        result = os.path.join(workdir, f"out_{index}.txt")
        with open(source, "w") as f:
            f.write("# re im\n")
            for value in data:
                f.write(f"{int(value.real)} {int(value.imag)}\n")
        if subprocess.run([tool, "fft", "bittrue", source, result]).returncode != 0:
            failures.append(f"{label}: the model did not run")
            continue
        table = np.loadtxt(result, comments="#", ndmin=2)
        if table.shape != (POINTS, 3):
            failures.append(f"{label}: {table.shape} values, {POINTS} records of 3 expected")
            continue
        seen = (table[:, 0] + 1j * table[:, 1]) * np.exp2(table[:, 2])
        sqnr = sqnr_db(np.fft.fft(data), seen)
        print(f"{NAME}: {label}: model SQNR {sqnr:.2f} dB against numpy.fft")
        if sqnr < SQNR_MIN_DB:
            failures.append(f"{label}: SQNR {sqnr:.2f} dB below {SQNR_MIN_DB} dB")
    for failure in failures:
        print(f"{NAME}: {failure}")
    print("RESULT: PASS" if not failures else "RESULT: FAIL")
    return 0 if not failures else 1


if __name__ == "__main__":
    sys.exit(main())
