#!/usr/bin/env python3
"""Draw and run the planted-fault (mutant) table of the RTL."""
import argparse
import csv
import os
import re
import resource
import shutil
import subprocess
import sys
import tempfile
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]

# Fixed operator list, tried in order from a position given by the row number
OPERATORS = [
    (r" == ", " != "),
    (r" != ", " == "),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r" && ", " || "),
    (r" \|\| ", " && "),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" >>> ", " >> "),
    (r"\bif \((.*)\)( begin)?$", r"if (!(\1))\2"),
]

# The test that each unit's faults run against
UNIT_TESTS = {
    "fifo": "leaves_fifo",
    "lfsr": "leaves_lfsr",
    "cordic": "leaves_cordic",
    "fe": "fe_bittrue",
    "regs": "regs_commit",
    "rsmp": "rsmp_random",
    "corr": "corr_vectors",
    "acq": "acq_cfo0",
    "trk": "trk_dpll",
    "chest": "chest_small",
    "pnr": "pnr_fh420",
    "fft": "fft_bittrue",
    "eq": "eq_small",
    "sched": "sched_own",
}

CONTROL = re.compile(r"\b(if|case|state|valid|ready|busy|done|start|last|enable|en|we|flush|"
                     r"count|counter|owner|grant|req|rsp|commit|lock)\w*", re.I)


def unit_of(path):
    name = os.path.basename(path)[len("hfs_"):-len(".sv")]
    for unit in UNIT_TESTS:
        if name == unit or name.startswith(unit + "_") or name.startswith("async_" + unit):
            return unit
    if name == "chipgen":
        return "lfsr"
    return None


def candidates():
    rows = []
    for name in sorted(os.listdir(os.path.join(ROOT, "rtl"))):
        if not name.endswith(".sv") or unit_of(name) is None:
            continue
        path = os.path.join("rtl", name)
        in_checks = False
        with open(os.path.join(ROOT, path)) as handle:
            lines = handle.read().split("\n")
        counts = {}
        for text in lines:
            counts[text.strip()] = counts.get(text.strip(), 0) + 1
        if True:
            for number, text in enumerate(lines, 1):
                line = text.rstrip("\n")
                stripped = line.strip()
                if stripped.startswith("`ifndef SYNTHESIS"):
                    in_checks = True
                if stripped.startswith("`endif"):
                    in_checks = False
                if in_checks or stripped.startswith("//") or not stripped:
                    continue
                # A fault must name one line, and a reset branch is not a fault of the logic
                if counts[stripped] > 1 or "rst_n" in stripped:
                    continue
                if re.match(r"(logic|localparam|parameter|input|output|typedef|import|module)\b",
                            stripped):
                    continue
                if any(re.search(pattern, line) for pattern, _ in OPERATORS):
                    kind = "control" if CONTROL.search(line) else "data"
                    rows.append((path, number, line, kind))
    return rows


def mutate(line, start):
    for step in range(len(OPERATORS)):
        pattern, replacement = OPERATORS[(start + step) % len(OPERATORS)]
        if re.search(pattern, line):
            return re.sub(pattern, replacement, line, count=1)
    return None


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return [row for row in csv.DictReader(
            (line for line in handle if not line.startswith("#")), delimiter="\t")]


def draw(count, seed):
    rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    pool = [c for c in candidates() if (c[0], c[2]) not in taken]
    lines = "\n".join(f"{index}" for index in range(len(pool))) + "\n"
    with tempfile.NamedTemporaryFile() as source:
        source.write((seed * 4096).encode())
        source.flush()
        order = subprocess.run(["shuf", f"--random-source={source.name}"], input=lines,
                               capture_output=True, text=True, check=True).stdout.split()
    picked = {"control": [], "data": []}
    for index in order:
        path, number, line, kind = pool[int(index)]
        if len(picked[kind]) < count // 2:
            picked[kind].append((path, number, line, kind))
    next_id = len(rows) + 1
    for path, number, line, kind in picked["control"] + picked["data"]:
        new = mutate(line, next_id)
        rows.append({"id": f"M{next_id:02d}", "unit": unit_of(path), "kind": kind, "file": path,
                     "line": str(number), "old": line.strip(), "new": new.strip(),
                     "test": UNIT_TESTS[unit_of(path)]})
        next_id += 1
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w") as handle:
        handle.write("# Planted faults: each row is applied to a copy of the tree and run "
                     "against its test by make mutants\n")
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def run_one(row, build):
    copy = os.path.join(build, "mutants", row["id"])
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for item in ["Makefile", "rtl", "dv", "scripts", "sw", "syn", ".verible-format"]:
        source = os.path.join(ROOT, item)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(copy, item))
        elif os.path.exists(source):
            shutil.copy(source, copy)
    target = os.path.join(copy, row["file"])
    with open(target) as handle:
        text = handle.read().split("\n")
    hits = [index for index, line in enumerate(text) if line.strip() == row["old"]]
    if len(hits) != 1:
        return "gone"
    index = hits[0]
    text[index] = text[index].replace(row["old"], row["new"])
    with open(target, "w") as handle:
        handle.write("\n".join(text))
    # The model tools of the main build are reused when current, and each copy compiles on
    # one core, so the workers alone bound the load
    tools = os.path.join(build, "model")
    if os.path.isdir(tools):
        shutil.copytree(tools, os.path.join(copy, "build", "model"))
    # The copy's make runs on its own, outside the job slots of a make that started this one,
    # and takes the run-time library objects of the main build
    environment = {key: value for key, value in os.environ.items()
                   if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    environment["HFS_RUNTIME_CACHE"] = os.path.join(build, "sim", "runtime")
    result = subprocess.run(["make", "--no-print-directory", "-C", copy, f"test-{row['test']}",
                             "BUILD=build", "MODEL_JOBS=1"], capture_output=True, text=True,
                            env=environment)
    verdict_file = os.path.join(copy, "build", "results", row["test"] + ".res")
    verdict = open(verdict_file).read() if os.path.exists(verdict_file) else ""
    log = os.path.join(copy, "build", row["test"], "test.log")
    log_text = open(log).read() if os.path.exists(log) else ""
    if "build exited" in verdict:
        return "no-build"
    if "timed out" in verdict:
        return "timeout"
    if verdict.startswith("FAIL") or result.returncode != 0:
        return "killed"
    if verdict.startswith("PASS"):
        return "survived"
    return "error" if log_text == "" else "killed"


def listed(name):
    entries = {}
    path = os.path.join(ROOT, "dv", "mutants", name)
    if not os.path.exists(path):
        return entries
    with open(path) as handle:
        for line in handle:
            if line.strip() and not line.startswith("#"):
                words = line.split()
                entries[words[0]] = words[1:]
    return entries


def file_list(tree):
    with open(os.path.join(ROOT, "rtl", "hfs_large.f")) as handle:
        words = handle.read().split()
    defines = [w[len("+define+"):] for w in words if w.startswith("+define+")]
    files = [os.path.join(tree, w) for w in words if w.endswith(".sv")]
    return " ".join(f"-D {d}" for d in defines), " ".join(files)


def prove(row, build):
    """Prove a surviving fault equivalent: the flattened unit of the original tree against
    the mutated copy, flops matched by name, then structural merge, SAT and induction."""
    copy = os.path.join(build, "mutants", row["id"])
    module = os.path.basename(row["file"])[:-len(".sv")]
    script = []
    for name, tree in (("gold", ROOT), ("gate", copy)):
        defines, files = file_list(tree)
        script += [f"read_slang {defines} --top {module} {files}",
                   f"prep -flatten -top {module}",
                   "memory_map",
                   "opt_clean",
                   f"rename {module} {name}",
                   f"design -stash {name}"]
    script += ["design -copy-from gold -as gold gold",
               "design -copy-from gate -as gate gate",
               "async2sync",
               "equiv_make gold gate equiv",
               "hierarchy -top equiv",
               "equiv_struct",
               "equiv_simple -seq 2",
               "equiv_induct",
               "equiv_status -assert"]
    with open(os.path.join(copy, "equiv.ys"), "w") as handle:
        handle.write("\n".join(script) + "\n")
    try:
        result = subprocess.run(["yosys", "-q", "-l", "equiv.log", "equiv.ys"], cwd=copy,
                                capture_output=True, text=True, timeout=1800)
    except subprocess.TimeoutExpired:
        return "proof timed out"
    log = open(os.path.join(copy, "equiv.log")).read()
    if result.returncode == 0 and "Equivalence successfully proven" in log:
        return "proved equivalent"
    return "not proved"


def durations():
    seconds = {}
    path = os.path.join(ROOT, "dv", "bin", "durations.txt")
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                words = line.split()
                if len(words) >= 2 and words[1].isdigit():
                    seconds[words[0]] = int(words[1])
    return seconds


def order(rows):
    """Rows with a proof to follow their test first, then from the longest test down."""
    equivalent = listed("equivalent.txt")
    seconds = durations()
    return sorted(rows, key=lambda row: (row["id"] not in equivalent,
                                         -seconds.get(row["test"], 0), row["id"]))


def result_files(build, ident):
    results = os.path.join(build, "results")
    return (os.path.join(results, f"mutant-{ident}.res"),
            os.path.join(results, f"mutant-{ident}.time"))


def trim(build, row):
    """Drop the copy's models and stimulus once the verdict is in, keeping its test log, so
    that the planted faults do not hold a full build each."""
    copy = os.path.join(build, "mutants", row["id"])
    for item in ("sim", "model"):
        shutil.rmtree(os.path.join(copy, "build", item), ignore_errors=True)
    run = os.path.join(copy, "build", row["test"])
    if os.path.isdir(run):
        for name in os.listdir(run):
            path = os.path.join(run, name)
            if name != "test.log":
                if os.path.isdir(path):
                    shutil.rmtree(path, ignore_errors=True)
                else:
                    os.remove(path)


def one(build, ident):
    rows = {row["id"]: row for row in read_table()}
    if ident not in rows:
        print(f"{ident}: no such row in {os.path.relpath(TABLE, ROOT)}")
        return 1
    row = rows[ident]
    start = time.time()
    verdict = run_one(row, build)
    proof = ""
    if verdict == "survived" and ident in listed("equivalent.txt"):
        proof = prove(row, build)
    trim(build, row)
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    verdict_file, time_file = result_files(build, ident)
    os.makedirs(os.path.dirname(verdict_file), exist_ok=True)
    with open(verdict_file, "w") as handle:
        handle.write(f"{verdict}\t{proof}\n")
    with open(time_file, "w") as handle:
        handle.write(f"mutant-{ident} {int(time.time() - start)} "
                     f"cpu={int(usage.ru_utime + usage.ru_stime)} start={int(start)} "
                     f"end={int(time.time())}\n")
    print(f"mutant {ident} {row['test']}: {verdict} {proof}".rstrip())
    return 0


def report(build, ids):
    rows = [row for row in read_table() if not ids or row["id"] in ids]
    waived = listed("waived.txt")
    surviving = listed("surviving.txt")
    if len(waived) > 2:
        print("RESULT: FAIL more than two mutants waived")
        return 1
    verdicts = []
    proofs = {}
    for row in rows:
        verdict_file, _ = result_files(build, row["id"])
        if not os.path.exists(verdict_file):
            verdicts.append("no result")
            continue
        verdict, _, proof = open(verdict_file).read().rstrip("\n").partition("\t")
        verdicts.append(verdict)
        if proof:
            proofs[row["id"]] = proof
    survivors = [row for row, verdict in zip(rows, verdicts) if verdict == "survived"]
    killed = 0
    bad = []
    lines = []
    for row, verdict in zip(rows, verdicts):
        ident = row["id"]
        note = ""
        if verdict == "killed":
            killed += 1
        elif verdict in ("gone", "no-build"):
            note = "left out of the count"
        elif verdict == "survived" and proofs.get(ident) == "proved equivalent":
            note = "proved equivalent"
        elif verdict == "survived" and ident in waived:
            note = "waived: " + " ".join(waived[ident])
        elif verdict == "survived" and ident in surviving:
            note = "listed as surviving: " + " ".join(surviving[ident])
        else:
            note = proofs.get(ident, "not listed")
            bad.append(ident)
        print(f"{ident} {row['unit']:6} {row['test']:14} {verdict:9} {note}".rstrip())
        lines.append(f"{ident}\t{row['unit']}\t{row['test']}\t{verdict}\t{note}")
    os.makedirs(os.path.join(build, "mutants"), exist_ok=True)
    with open(os.path.join(build, "mutants", "results.tsv"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    counted = [v for v in verdicts if v not in ("gone", "no-build")]
    print(f"{killed} of {len(counted)} mutants killed, {len(survivors)} survived")
    if bad:
        print("RESULT: FAIL neither killed, proved, waived nor listed: " + " ".join(bad))
        return 1
    print("RESULT: PASS")
    return 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_cmd = sub.add_parser("draw")
    draw_cmd.add_argument("--count", type=int, default=30)
    draw_cmd.add_argument("--seed", default="hornfels-demod")
    sub.add_parser("ids")
    one_cmd = sub.add_parser("one")
    one_cmd.add_argument("--build", default=os.path.join(ROOT, "build"))
    one_cmd.add_argument("id")
    report_cmd = sub.add_parser("report")
    report_cmd.add_argument("--build", default=os.path.join(ROOT, "build"))
    report_cmd.add_argument("ids", nargs="*")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args.count, args.seed)
        return 0
    if args.command == "ids":
        print(" ".join(row["id"] for row in order(read_table())))
        return 0
    if args.command == "one":
        return one(args.build, args.id)
    return report(args.build, args.ids)


if __name__ == "__main__":
    sys.exit(main())
