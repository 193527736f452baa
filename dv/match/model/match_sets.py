"""Writes the matcher's test sets, each a folder with job.txt and its data files."""
import argparse
import pathlib
import sys
import zlib

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model" / "py"))

DESC_BYTES = 128
HEADER_BYTES = 16
RECORD_BYTES = HEADER_BYTES + DESC_BYTES
RECORD_WORDS = RECORD_BYTES // 4
PAGE = 4096
RATIO_LOWE = 41943  # 0.8 squared in Q0.16
ADDR_END = 1 << 40

# MEMORY PLAN
# Bases sit above 4 GB so that the high address registers matter.
QUERY_BASE = 0x12_3400_0000
MAP_BASE = 0x34_5600_0000
RESULT_BASE = 0x56_7800_0000

# SCENES OF THE ENGINE
MAP_SCENES = ("mixed_256x256", "mixed_rot90_256x256", "mixed_zoom075_192x192", "blobs_1024x256",
              "cloud_1024x256", "dense_1024x256")


class Job:
    def __init__(self, queries, entries, stride=DESC_BYTES, ratio=RATIO_LOWE, query_base=QUERY_BASE,
                 map_base=MAP_BASE, result_base=RESULT_BASE, headers=None):
        self.queries = np.asarray(queries, dtype=np.uint8).reshape(-1, DESC_BYTES)
        self.entries = np.asarray(entries, dtype=np.uint8).reshape(-1, DESC_BYTES)
        self.stride = stride
        self.ratio = ratio
        self.query_base = query_base
        self.map_base = map_base
        self.result_base = result_base
        self.headers = headers  # bytes in front of each query when the stride leaves room

    def query_image(self, rng):
        """The query span, with the gaps filled by headers or random bytes."""
        count = len(self.queries)
        lead = HEADER_BYTES if self.headers is not None else 0
        span = np.frombuffer(rng.bytes(lead + (count - 1) * self.stride + DESC_BYTES), dtype=np.uint8).copy()
        for index in range(count):
            start = lead + index * self.stride
            if self.headers is not None:
                span[start - HEADER_BYTES:start] = self.headers[index]
            span[start:start + DESC_BYTES] = self.queries[index]
        return span, self.query_base - lead

    def write(self, folder, seed):
        rng = np.random.default_rng(seed)
        folder.mkdir(parents=True, exist_ok=True)
        span, span_base = self.query_image(rng)
        (folder / "query.bin").write_bytes(span.tobytes())
        (folder / "map.bin").write_bytes(self.entries.tobytes())
        lines = [
            f"q_base 0x{self.query_base:010x}", f"q_stride {self.stride}", f"q_count {len(self.queries)}",
            f"m_base 0x{self.map_base:010x}", f"m_count {len(self.entries)}",
            f"r_base 0x{self.result_base:010x}", f"ratio {self.ratio}",
            f"load query.bin 0x{span_base:010x}", f"load map.bin 0x{self.map_base:010x}",
        ]
        (folder / "job.txt").write_text("\n".join(lines) + "\n")


def uniform(rng, count, high=256):
    return rng.integers(0, high, size=(count, DESC_BYTES), dtype=np.uint8)


# SIFT RECORDS
def engine_records(scene, model, registers):
    model.run(ROOT / "dv" / "tests" / "cases" / f"{scene}.pgm", registers)
    count = model.lib.skr_model_record_count()
    if count <= 0:
        raise RuntimeError(f"the engine's model gives no record for {scene}")
    words = np.array([[model.lib.skr_model_record_word(index, word) & 0xFFFFFFFF
                       for word in range(RECORD_WORDS)] for index in range(count)], dtype="<u4")
    return words.view(np.uint8).reshape(count, RECORD_BYTES)


def sift_job(model_lib, query_scene):
    from cmodel import BitExactModel
    from settings import Settings

    model = BitExactModel(model_lib)
    registers = Settings.load(ROOT / "dv" / "tests" / "cases" / "standard.set").registers
    entries = np.concatenate([engine_records(scene, model, registers)[:, HEADER_BYTES:] for scene in MAP_SCENES])
    records = engine_records(query_scene, model, registers)
    return Job(records[:, HEADER_BYTES:], entries, stride=RECORD_BYTES, headers=records[:, :HEADER_BYTES],
               query_base=QUERY_BASE + HEADER_BYTES)


# PLANTED NEAR MATCHES
def planted(rng, query_count, entry_count, ratio=RATIO_LOWE):
    entries = uniform(rng, entry_count, 64)
    picks = rng.integers(0, entry_count, size=query_count)
    noise = rng.integers(-3, 4, size=(query_count, DESC_BYTES))
    queries = np.clip(entries[picks].astype(int) + noise, 0, 255)
    # every third query has a second near entry, so the ratio test fails
    for index in range(0, query_count, 3):
        twin = rng.integers(0, entry_count)
        entries[twin] = np.clip(queries[index] + rng.integers(-3, 4, size=DESC_BYTES), 0, 255)
    headers = uniform(rng, query_count)[:, :HEADER_BYTES]
    return Job(queries, entries, stride=RECORD_BYTES, ratio=ratio, headers=headers,
               query_base=QUERY_BASE + HEADER_BYTES)


# DUPLICATES AND EQUAL DISTANCES
def ties(rng, query_count, entry_count):
    entries = uniform(rng, entry_count, 4)
    for index in range(0, entry_count - 8, 9):
        entries[index + 5] = entries[index]
    queries = uniform(rng, query_count, 4)
    queries[0] = entries[7]
    queries[1] = entries[0]  # equal to an entry that has a duplicate
    # a query equal to an entry, with two more entries at one distance
    queries[2] = entries[3]
    for index, column in ((10, 0), (11, 1)):
        entries[index] = queries[2]
        entries[index, column] = queries[2, column] + 2
    return Job(queries, entries, stride=160)


def extremes():
    queries = np.zeros((5, DESC_BYTES), dtype=np.uint8)
    entries = np.full((4, DESC_BYTES), 255, dtype=np.uint8)
    return Job(queries, entries)


# RATIO BOUNDARY
def hadamard_row(index):
    return np.array([bin(index & column).count("1") & 1 for column in range(DESC_BYTES)], dtype=np.uint8) * 255


def at_distance(base, dist, offset):
    """An entry at exactly dist from base, changing bytes from offset on."""
    entry = base.astype(int).copy()
    left = dist
    position = offset
    while left > 0:
        step = min(int(np.sqrt(left)), 255)
        while step * step > left:
            step -= 1
        column = position % DESC_BYTES
        entry[column] = base[column] + step if base[column] == 0 else base[column] - step
        left -= step * step
        position += 1
        if position - offset >= DESC_BYTES:
            raise ValueError(f"distance {dist} needs more than {DESC_BYTES} bytes")
    return entry.astype(np.uint8)


def ratio_job(rng, ratio, pairs):
    """Query j on its own Hadamard pattern, with its best and second entries at
    the given distances and far ones between them in index order."""
    queries = []
    entries = []
    for index, (best, second) in enumerate(pairs):
        base = hadamard_row(index + 1)
        queries.append(base)
        entries.append(at_distance(base, second, 0))
        entries.append(at_distance(base, best, 64))
    entries.append(np.full(DESC_BYTES, 128, dtype=np.uint8))
    order = rng.permutation(len(entries))
    return Job(np.array(queries), np.array(entries)[order], ratio=ratio)


def ratio_pairs(ratio):
    """Exact equality d1 x 2^16 = R x d2 (fails) and d1 x 2^16 = R x d2 - 1 (passes)."""
    inverse = pow(ratio, -1, 1 << 16)
    pairs = []
    for k in (1, 3, 7):
        pairs.append((ratio * k, k << 16))
    for t in (0, 2, 5):
        second = inverse + (t << 16)
        pairs.append(((ratio * second - 1) >> 16, second))
    pairs.append((40000, 40000))
    return pairs


def ratio_max_pairs():
    return [(65534, 65535), (65535, 65536), (65535, 65535), (100, 101), (0, 1)]


# SETS
def sets(model_lib):
    table = {}

    def random_set(queries, entries, **options):
        name = f"rand_q{queries}_n{entries}"
        rng = np.random.default_rng(queries * 1_000_003 + entries)
        table[name] = lambda: Job(uniform(rng, queries), uniform(rng, entries), **options)

    for queries in (1, 7, 8, 9, 40, 63, 64, 65, 512, 513, 576, 1100):
        random_set(queries, 2 if queries == 1 else 257)
    random_set(24, 3000)
    # A map of two entries, so sweeps run passes ahead of the loads: eight
    # passes in the shipped and in the small build.
    random_set(4096, 2)
    random_set(128, 2)
    random_set(3, 131071)
    random_set(520, 4096)
    random_set(1024, 4096)
    random_set(64, 4096)
    random_set(100, 40)
    table["sift_rot30"] = lambda: sift_job(model_lib, "mixed_rot30_256x256")
    table["sift_zoom125"] = lambda: sift_job(model_lib, "mixed_zoom125_240x240")
    table["planted"] = lambda: planted(np.random.default_rng(11), 70, 1000)
    table["ratio_zero"] = lambda: planted(np.random.default_rng(12), 30, 300, ratio=0)
    table["ties"] = lambda: ties(np.random.default_rng(13), 40, 600)
    table["extremes"] = extremes
    table["ratio_equal"] = lambda: ratio_job(np.random.default_rng(14), RATIO_LOWE, ratio_pairs(RATIO_LOWE))
    table["ratio_max"] = lambda: ratio_job(np.random.default_rng(15), 65535, ratio_max_pairs())

    # Query reads, map entries and result bursts across 4 KB pages.
    def pages():
        rng = np.random.default_rng(16)
        return Job(uniform(rng, 100, 64), uniform(rng, 500, 64), stride=208,
                   query_base=QUERY_BASE + PAGE - 48, map_base=MAP_BASE + PAGE - 64,
                   result_base=RESULT_BASE + PAGE - 12 * 16)
    table["pages"] = pages

    # Each region in turn ends exactly at 2^40.
    def top_end(region):
        rng = np.random.default_rng(17)
        job = Job(uniform(rng, 20), uniform(rng, 100), stride=144)
        ends = {"query": 19 * 144 + DESC_BYTES, "map": DESC_BYTES * 100, "result": 16 * 20}
        bases = {"query": ADDR_END - (3 << 30), "map": ADDR_END - (2 << 30), "result": ADDR_END - (1 << 30)}
        bases[region] = ADDR_END - ends[region]
        job.query_base, job.map_base, job.result_base = bases["query"], bases["map"], bases["result"]
        return job
    for region in ("query", "map", "result"):
        table[f"top_end_{region}"] = lambda region=region: top_end(region)
    return table


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--model-lib", required=True)
    parser.add_argument("names", nargs="*")
    args = parser.parse_args()
    table = sets(args.model_lib)
    names = args.names or sorted(table)
    for name in names:
        if name not in table:
            sys.exit(f"match_sets: no set named {name}")
        table[name]().write(args.out / name, zlib.crc32(name.encode()))
    (args.out / "sets.txt").write_text("\n".join(names) + "\n")
    print(f"match_sets: {len(names)} sets in {args.out}")


if __name__ == "__main__":
    main()
