#!/usr/bin/python3
"""Compare the RTL transforms of a run directory with numpy.fft and closed forms."""

import sys

import numpy as np

POINTS = 3780
SQNR_MIN_DB = 62.0
STIMULUS = {
    0: "random",
    1: "random, shifted by 3",
    2: "impulse",
    3: "tone",
    4: "small random",
    5: "corner",
    6: "sparse",
    7: "alternating",
    8: "random, loaded at acceptance",
    9: "sum of four random",
    10: "peak in the last word of pass 1",
    11: "sum of four random, loaded at acceptance",
}
RANDOM_FULL_SCALE = (0, 1, 8)


def sqnr_db(reference, seen):
    error = np.sum(np.abs(seen - reference) ** 2)
    power = np.sum(np.abs(reference) ** 2)
    if error == 0:
        return np.inf
    return 10 * np.log10(power / error)


def closed_form(stimulus, param, data):
    k = np.arange(POINTS)
    if stimulus == 2:
        return data[param] * np.exp(-2j * np.pi * ((k * param) % POINTS) / POINTS)
    if stimulus == 3:
        spectrum = np.zeros(POINTS, complex)
        spectrum[param] = POINTS * 2047 * 16
        return spectrum
    if stimulus == 5:
        spectrum = np.zeros(POINTS, complex)
        spectrum[0] = POINTS * (-32768 - 32768j)
        return spectrum
    return None


def main():
    if len(sys.argv) != 4:
        print("usage: check_fft.py RUN_DIR TEST_NAME JOBS")
        return 2
    run_dir, name, expected = sys.argv[1], sys.argv[2], int(sys.argv[3])
    failures = []
    vectors = np.loadtxt(f"{run_dir}/fft_vectors.txt", comments="#", dtype=np.int64, ndmin=2)
    jobs = np.loadtxt(f"{run_dir}/fft_jobs.txt", comments="#", dtype=np.int64, ndmin=2)
    if len(jobs) != expected:
        failures.append(f"{len(jobs)} jobs in the run, {expected} expected")

    random_sqnr = []
    for job, kind, headroom, exponent, cycles, stimulus, param in jobs:
        rows = vectors[vectors[:, 0] == job]
        if len(rows) != POINTS or not np.array_equal(rows[:, 3], np.arange(POINTS)):
            failures.append(f"job {job}: {len(rows)} records, not points 0 to {POINTS - 1}")
            continue
        if not np.all(rows[:, 8] == exponent):
            failures.append(f"job {job}: exponent differs between the two files")
        data = rows[:, 4] + 1j * rows[:, 5]
        seen = (rows[:, 6] + 1j * rows[:, 7]) * np.exp2(float(exponent))
        sqnr = sqnr_db(np.fft.fft(data), seen)
        line = (f"{name}: job {job} ({STIMULUS.get(stimulus, stimulus)}, headroom {headroom}): "
                f"SQNR {sqnr:.2f} dB against numpy.fft, exponent {exponent}, {cycles} cycles")
        exact = closed_form(stimulus, param, data)
        if exact is not None:
            closed = sqnr_db(exact, seen)
            line += f", {closed:.2f} dB against the closed form"
            if closed < SQNR_MIN_DB:
                failures.append(f"job {job}: {closed:.2f} dB against the closed form")
        print(line)
        if sqnr < SQNR_MIN_DB:
            failures.append(f"job {job}: SQNR {sqnr:.2f} dB below {SQNR_MIN_DB} dB")
        if stimulus in RANDOM_FULL_SCALE:
            random_sqnr.append(sqnr)

    if random_sqnr:
        print(f"{name}: minimum SQNR over {len(random_sqnr)} full-scale random 12-bit transforms: "
              f"{min(random_sqnr):.2f} dB (target {SQNR_MIN_DB} dB)")
    else:
        failures.append("no full-scale random transform in the run")
    if len(jobs):
        print(f"{name}: {jobs[0, 4]} cycles per transform, accepting cycle to response")
    for failure in failures:
        print(f"{name}: {failure}")
    print("RESULT: PASS" if not failures else "RESULT: FAIL")
    return 0 if not failures else 1


if __name__ == "__main__":
    sys.exit(main())
