#!/usr/bin/env python3
import argparse
import os
import shlex
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from draw import read_table  # noqa: E402

KILLED = "killed"
SURVIVED = "survived"
WAIVED = "waived"
NO_BUILD = "no_build"
LINE_GONE = "line_gone"
TIMEOUT = "timeout"
BASELINE_FAILS = "baseline_fails"
PASSING = {KILLED, WAIVED}

COPY_SKIPS = {"build", ".git", ".ci"}

# Units that import another unit's packages or modules, as in the lint make include.
UNIT_DEPS = {"arith": ["refine"], "orient": ["refine", "arith"], "desc": ["refine", "arith"]}


def read_waivers(path):
    waivers = {}
    if not os.path.exists(path):
        return waivers
    with open(path, encoding="utf-8") as handle:
        for text in handle:
            if not text.strip() or text.startswith("#"):
                continue
            mutant, _, reason = text.rstrip("\n").partition("\t")
            if not reason.strip():
                sys.exit(f"run.py: waiver of mutant {mutant} gives no reason")
            waivers[mutant.strip()] = reason.strip()
    if len(waivers) > 2:
        sys.exit(f"run.py: {len(waivers)} mutants waived, at most 2 are allowed")
    return waivers


def copy_file(source, target):
    # Compilers leave short-lived files in the work tree, so one may vanish mid-copy.
    try:
        shutil.copy2(source, target)
    except FileNotFoundError:
        pass


def copy_tree(root, target):
    if os.path.exists(target):
        shutil.rmtree(target)
    shutil.copytree(root, target, symlinks=True, copy_function=copy_file,
                    ignore=lambda folder, names: COPY_SKIPS & set(names) if folder == root else set())


def find_line(lines, row):
    """Index of the row's line: at its number if the text is there, else where the text alone is."""
    number = int(row["line"]) - 1
    if 0 <= number < len(lines) and lines[number].strip() == row["old"]:
        return number
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return None
    return min(matches, key=lambda index: abs(index - number))


def apply(copy, row):
    path = os.path.join(copy, row["file"])
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    index = find_line(lines, row)
    if index is None:
        return None
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return index + 1


def list_holds(listing, path):
    if not os.path.exists(listing):
        return False
    folder = os.path.dirname(listing)
    with open(listing, encoding="utf-8") as handle:
        return any(os.path.normpath(os.path.join(folder, text.strip())) == path
                   for text in handle if text.strip())


def builds(copy, row, log):
    """The mutated design compiles in the language front end, errors only."""
    rtl = os.path.join(copy, "rtl")
    top_list = os.path.join(rtl, "skr_sift.f")
    unit_list = os.path.join(rtl, row["unit"], row["unit"] + ".f")
    if list_holds(top_list, os.path.join(copy, row["file"])):
        command = ["slang", "--top", "skr_sift", "-F", top_list]
    else:
        command = ["slang", os.path.join(rtl, "pkg", "skr_pkg.sv"),
                   "-F", os.path.join(rtl, "common", "common.f")]
        for dependency in UNIT_DEPS.get(row["unit"], []):
            command += ["-F", os.path.join(rtl, dependency, dependency + ".f")]
        if os.path.exists(unit_list) and row["unit"] != "common":
            command += ["-F", unit_list]
    command += ["-F", os.path.join(rtl, "macros", "macros.f"), "-Wnone", "--error-limit", "0"]
    with open(log, "w", encoding="utf-8") as handle:
        handle.write("$ " + " ".join(command) + "\n")
        handle.flush()
        result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, check=False)
    return result.returncode == 0


def run_test(copy, test, log, timeout, make, make_jobs):
    # One failed top-level test kills a mutant, so the rest of the list is not run.
    command = [make, f"-j{make_jobs}", "-C", copy, f"ROOT={copy}", f"BUILD={copy}/build", "TOP_FAIL_FAST=1"]
    command += shlex.split(test)
    with open(log, "w", encoding="utf-8") as handle:
        handle.write("$ " + " ".join(command) + "\n")
        handle.flush()
        try:
            result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout, check=False, start_new_session=True)
        except subprocess.TimeoutExpired:
            return None
    return result.returncode


def main():
    parser = argparse.ArgumentParser(description="Run each mutant of the table against its test.")
    parser.add_argument("--root", required=True)
    parser.add_argument("--table", required=True)
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--units", default="", help="run only the rows of these units")
    parser.add_argument("--ids", default="", help="run only these rows")
    parser.add_argument("--timeout", type=int, default=900, help="seconds for one test run")
    parser.add_argument("--make", default=os.environ.get("MAKE", "make"))
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)), help="rows run at once")
    parser.add_argument("--make-jobs", type=int, default=2, help="jobs of each row's own make")
    parser.add_argument("--passed", default="",
                        help="tests that have just passed on this tree, which need no baseline run")
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    build = os.path.abspath(args.build)
    if not os.path.exists(args.table):
        sys.exit(f"mutants: FAILED, no table at {args.table}")
    rows = read_table(args.table)
    waivers = read_waivers(args.waivers)
    if args.units:
        rows = [row for row in rows if row["unit"] in args.units.split()]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids.split()]
    if not rows:
        sys.exit("mutants: FAILED, no rows selected from the table")
    os.makedirs(build, exist_ok=True)

    # BASELINE
    # Every test must pass on the unchanged RTL, or its kills would mean nothing.
    def run_baseline(test):
        name = "baseline_" + "_".join(shlex.split(test)).replace("/", "_").replace("=", "_")
        copy = os.path.join(build, name)
        copy_tree(root, copy)
        code = run_test(copy, test, os.path.join(build, name + ".log"), args.timeout, args.make, args.make_jobs)
        print(f"baseline {test}: {'passes' if code == 0 else 'FAILS' if code is not None else 'TIMEOUT'}",
              flush=True)
        return code == 0

    passed = set(args.passed.split())
    tests = sorted({row["test"] for row in rows} - passed)
    for test in sorted({row["test"] for row in rows} & passed):
        print(f"baseline {test}: passed in this make", flush=True)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        baseline = dict(zip(tests, pool.map(run_baseline, tests)))
    baseline.update({test: True for test in passed})

    # MUTANTS
    def run_row(row):
        name = f"m{int(row['id']):03d}"
        copy = os.path.join(build, name)
        log = os.path.join(build, name + ".log")
        if not baseline[row["test"]]:
            status = BASELINE_FAILS
        else:
            copy_tree(root, copy)
            if apply(copy, row) is None:
                status = LINE_GONE
            elif not builds(copy, row, log):
                status = NO_BUILD
            else:
                code = run_test(copy, row["test"], log, args.timeout, args.make, args.make_jobs)
                if code is None:
                    status = TIMEOUT
                elif code != 0:
                    status = KILLED
                elif row["id"] in waivers:
                    status = WAIVED
                else:
                    status = SURVIVED
            if status in PASSING:
                shutil.rmtree(copy, ignore_errors=True)
        print(f"{name} {row['file']}:{row['line']} {row['operator']} [{row['test']}] {status}", flush=True)
        return status

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(zip(rows, pool.map(run_row, rows)))

    # REPORT
    with open(os.path.join(build, "results.tsv"), "w", encoding="utf-8") as handle:
        handle.write("id\tfile\tline\ttest\tstatus\told\tnew\n")
        for row, status in results:
            handle.write("\t".join([row["id"], row["file"], row["line"], row["test"], status,
                                    row["old"], row["new"]]) + "\n")
    counts = {}
    for _, status in results:
        counts[status] = counts.get(status, 0) + 1
    print("mutants: " + ", ".join(f"{count} {status}" for status, count in sorted(counts.items())))
    for row, status in results:
        if status == SURVIVED:
            print(f"SURVIVOR {row['id']}: {row['file']}:{row['line']}\n  old: {row['old']}\n  new: {row['new']}")
        elif status == WAIVED:
            print(f"waived {row['id']}: {waivers[row['id']]}")
        elif status in (NO_BUILD, LINE_GONE):
            print(f"row {row['id']} must leave the table ({status}): {row['file']}:{row['line']}")
    failed = [status for _, status in results if status not in PASSING]
    if failed:
        print(f"mutants: FAILED, {len(failed)} of {len(results)} rows not killed or waived")
        sys.exit(1)
    print(f"mutants: every one of {len(results)} rows killed or waived")


if __name__ == "__main__":
    main()
