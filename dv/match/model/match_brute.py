"""Checks the matcher's C model against a NumPy brute force on every test set."""
import argparse
import ctypes
import pathlib
import subprocess
import sys
import tempfile

import numpy as np

DESC_BYTES = 128
RESULT_BYTES = 16
MAX_BEATS = 16
PAGE = 4096
ADDR_END = 1 << 40
BUILDS = ((64, 8), (8, 2), (2, 1))


# JOB FILES
def read_job(path):
    settings = {}
    loads = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words or words[0].startswith("#"):
            continue
        if words[0] == "load" and len(words) == 3:
            loads.append((path.parent / words[1], int(words[2], 0)))
        elif len(words) == 2:
            settings[words[0]] = int(words[1], 0)
        else:
            raise ValueError(f"{path}:{number}: unparsed line")
    if len(settings) != 7:
        raise ValueError(f"{path}: {len(settings)} of the 7 settings")
    return settings, loads


class Memory:
    """Loaded files, later ones on top; bytes never written read 0."""

    def __init__(self, loads):
        self.blocks = [(base, np.fromfile(path, dtype=np.uint8)) for path, base in loads]

    def read(self, addresses):
        values = np.zeros(addresses.shape, dtype=np.uint8)
        for base, data in self.blocks:
            inside = (addresses >= base) & (addresses < base + len(data))
            values[inside] = data[addresses[inside] - base]
        return values


# BRUTE FORCE
def nearest_two(queries, entries):
    query_norms = np.einsum("ij,ij->i", queries, queries)
    entry_norms = np.einsum("ij,ij->i", entries, entries)
    dist = query_norms[:, None] + entry_norms[None, :] - 2 * (queries @ entries.T)
    rows = np.arange(len(queries))
    best = np.argmin(dist, axis=1)  # the first of equal minima
    best_dist = dist[rows, best]
    dist[rows, best] = np.iinfo(np.int64).max
    second = np.argmin(dist, axis=1)
    return best, best_dist, second, dist[rows, second]


def expected_results(job, memory):
    count, entries = job["q_count"], job["m_count"]
    offsets = np.arange(DESC_BYTES, dtype=np.int64)
    query_addr = job["q_base"] + job["q_stride"] * np.arange(count, dtype=np.int64)[:, None] + offsets
    map_addr = job["m_base"] + DESC_BYTES * np.arange(entries, dtype=np.int64)[:, None] + offsets
    queries = memory.read(query_addr).astype(np.int64)
    mapped = memory.read(map_addr).astype(np.int64)
    best, best_dist, second, second_dist = nearest_two(queries, mapped)
    passed = best_dist * 65536 < job["ratio"] * second_dist

    out = np.zeros((count, RESULT_BYTES), dtype=np.uint8)
    fields = ((0, 2, np.arange(count)), (2, 3, best), (5, 3, second), (8, 3, best_dist), (11, 3, second_dist),
              (14, 1, passed.astype(np.int64)))
    for start, width, values in fields:
        for byte in range(width):
            out[:, start + byte] = (values >> (8 * byte)) & 0xFF
    return out, passed


def expected_plan(job, num_pe, num_slots, passed):
    count = job["q_count"]
    pass_queries = num_pe * num_slots
    passes = [(first, -(-min(pass_queries, count - first) // num_pe)) for first in range(0, count, pass_queries)]
    bursts = []
    for index in range(count):
        addr = job["r_base"] + RESULT_BYTES * index
        opens = (not bursts or index % pass_queries == 0 or addr % PAGE == 0 or bursts[-1][1] == MAX_BEATS)
        if opens:
            bursts.append([index, 1])
        else:
            bursts[-1][1] += 1
    counts = {"CFG_CODE": 0, "CNT_RESULTS": count, "CNT_PASSED": int(passed.sum()), "CNT_PASSES": len(passes),
              "CNT_ARRAY_BEATS": 8 * job["m_count"] * sum(rows for _, rows in passes)}
    return counts, passes, [tuple(burst) for burst in bursts]


def read_counts(path):
    counts, passes, bursts = {}, [], []
    for line in path.read_text().splitlines():
        words = line.split()
        if words[0] == "PASS":
            passes.append((int(words[1]), int(words[2])))
        elif words[0] == "BURST":
            bursts.append((int(words[1]), int(words[2])))
        else:
            counts[words[0]] = int(words[1])
    return counts, passes, bursts


def check_set(folder, cli, scratch):
    job, loads = read_job(folder / "job.txt")
    memory = Memory(loads)
    results, passed = expected_results(job, memory)
    failures = []
    for num_pe, num_slots in BUILDS:
        out = scratch / "results.bin"
        counts_path = scratch / "counts.txt"
        subprocess.run([cli, "--pe", str(num_pe), "--slots", str(num_slots), folder / "job.txt", out, counts_path],
                       check=True)
        seen = np.fromfile(out, dtype=np.uint8)
        if seen.size != results.size or not np.array_equal(seen.reshape(-1, RESULT_BYTES), results):
            rows = seen.reshape(-1, RESULT_BYTES) if seen.size == results.size else None
            first = int(np.argmax((rows != results).any(axis=1))) if rows is not None else -1
            failures.append(f"{folder.name} {num_pe}x{num_slots}: results differ, first at query {first}")
            continue
        counts, passes, bursts = read_counts(counts_path)
        want_counts, want_passes, want_bursts = expected_plan(job, num_pe, num_slots, passed)
        if counts != want_counts:
            failures.append(f"{folder.name} {num_pe}x{num_slots}: counts {counts}, expected {want_counts}")
        if passes != want_passes:
            failures.append(f"{folder.name} {num_pe}x{num_slots}: passes differ")
        if bursts != want_bursts:
            failures.append(f"{folder.name} {num_pe}x{num_slots}: write bursts differ")
    return failures, len(results), int(passed.sum())


# START CHECKS
def expected_code(q_base, stride, count, m_base, entries, r_base):
    query_end = q_base + (count - 1) * stride + DESC_BYTES
    map_end = m_base + DESC_BYTES * entries
    result_end = r_base + RESULT_BYTES * count
    rules = (count == 0, entries < 2, q_base % 16, stride % 16 or stride < DESC_BYTES, m_base % 16, r_base % 16,
             query_end > ADDR_END, map_end > ADDR_END, result_end > ADDR_END,
             r_base < query_end and q_base < result_end, r_base < map_end and m_base < result_end)
    for code, failing in enumerate(rules, 1):
        if failing:
            return code
    return 0


def check_codes(library, trials):
    model = ctypes.CDLL(str(library))
    model.skr_match_model_check.argtypes = [ctypes.c_int64, ctypes.c_int, ctypes.c_int, ctypes.c_int64, ctypes.c_int,
                                            ctypes.c_int64]
    rng = np.random.default_rng(5)
    seen_codes = set()
    failures = []
    near_end = (ADDR_END - 1, ADDR_END - 16, ADDR_END - 128, ADDR_END - 4096, 0, 16)
    for trial in range(trials):
        def address():
            if rng.integers(4) == 0:
                return int(rng.choice(near_end)) - int(rng.integers(0, 3)) * 16 * int(rng.integers(0, 300))
            return int(rng.integers(0, 1 << 16)) * (16 if rng.integers(3) else 1) + (int(rng.integers(0, 3)) << 20)
        q_base, m_base, r_base = max(address(), 0), max(address(), 0), max(address(), 0)
        stride = int(rng.choice((0, 16, 112, 120, 128, 144, 136, 65520, int(rng.integers(0, 1 << 16)))))
        count = int(rng.choice((0, 1, 2, 65535, int(rng.integers(0, 1 << 16)))))
        entries = int(rng.choice((0, 1, 2, 131071, int(rng.integers(0, 1 << 17)))))
        want = expected_code(q_base, stride, count, m_base, entries, r_base)
        seen = model.skr_match_model_check(q_base, stride, count, m_base, entries, r_base)
        seen_codes.add(want)
        if seen != want and len(failures) < 10:
            failures.append(f"start check {hex(q_base)} {stride} {count} {hex(m_base)} {entries} {hex(r_base)}: "
                            f"model {seen}, expected {want}")
    missing = sorted(set(range(12)) - seen_codes)
    if missing:
        failures.append(f"start check trials reached no case of codes {missing}")
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cli", required=True)
    parser.add_argument("--lib", required=True)
    parser.add_argument("--trials", type=int, default=20000)
    parser.add_argument("--sets", required=True, type=pathlib.Path, help="folder of the sets and their list")
    args = parser.parse_args()
    folders = [args.sets / name for name in (args.sets / "sets.txt").read_text().split()]
    if not folders:
        sys.exit("check-match-model: the list of sets is empty")

    failures = check_codes(pathlib.Path(args.lib).resolve(), args.trials)
    print(f"check-match-model: start checks, {args.trials} configurations")
    with tempfile.TemporaryDirectory() as scratch:
        for folder in folders:
            found, queries, passed = check_set(folder, args.cli, pathlib.Path(scratch))
            failures += found
            state = "FAIL" if found else "PASS"
            print(f"{state} {folder.name}: {queries} results, {passed} passing, builds "
                  + " ".join(f"{pe}x{slots}" for pe, slots in BUILDS))
    for failure in failures:
        print(f"ERROR: {failure}")
    print(f"check-match-model: {len(folders)} sets, {len(failures)} failures")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
