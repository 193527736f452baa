#!/usr/bin/env python3
import argparse
import pathlib
import sys

import numpy as np

import sift_double
from cmodel import BitExactModel
from pgm import read_pgm
from scenes import WIDE_BLOBS
from settings import CASES, Settings

POSITION_TOLERANCE = 1.0 / 8.0  # octave samples
ANGLE_TOLERANCE = 2.0  # degrees
BYTE_TOLERANCE = 1
FLAG_CANDIDATE = 1

# Keypoints of the double model on blobs of known scale. DoG level k lies
# between scales k and k + 1, so a blob of sigma b peaks near 2^(-1/6) b.
BLOB_SCENE = CASES / "blobs_1024x256.pgm"
BLOB_SMALLEST = 2.5  # sigma 2.0 lies below level 1 of octave 0
BLOB_POSITION = 0.05  # of sigma
BLOB_SCALE = 0.10

FOUND_TARGET = 0.97
EXTRA_TARGET = 0.03
BYTES_TARGET = 0.99

# The dense scenes hold most of the keypoints, so every target is also
# checked on the pool of the other scenes, where they cannot hide a miss.
DENSE_PREFIX = "dense_"
TALLY_FIELDS = ("reference", "measured", "found", "extra", "bytes", "close_bytes")


# RECORD FIELDS
def unpack(records):
    records = np.asarray(records, dtype=np.int64)

    def field(first, count):
        return sum(records[:, first + index] << (8 * index) for index in range(count))

    octave = records[:, 13] & 3
    return {
        "octave": octave,
        "x": field(0, 3) / 4096.0 / 2.0**octave,
        "y": field(3, 3) / 4096.0 / 2.0**octave,
        "angle": field(8, 2) * 360.0 / 65536.0,
        "flags": records[:, 15],
        "descriptor": records[:, 16:144],
    }


def reference_fields(records):
    octave = np.array([r["octave"] for r in records], dtype=np.int64)
    return {
        "octave": octave,
        "x": np.array([r["xo"] for r in records]),
        "y": np.array([r["yo"] for r in records]),
        "angle": np.array([np.degrees(r["angle"]) for r in records]),
        "descriptor": np.array([r["descriptor_bytes"] for r in records], dtype=np.int64).reshape(-1, 128),
    }


# MATCHING
def match(reference, measured):
    pairs = []
    for index in range(len(reference["x"])):
        same = np.nonzero(measured["octave"] == reference["octave"][index])[0]
        if len(same) == 0:
            continue
        distance = np.hypot(measured["x"][same] - reference["x"][index],
                            measured["y"][same] - reference["y"][index])
        turn = np.abs((measured["angle"][same] - reference["angle"][index] + 180.0) % 360.0 - 180.0)
        close = (distance <= POSITION_TOLERANCE) & (turn <= ANGLE_TOLERANCE)
        for candidate in np.nonzero(close)[0]:
            pairs.append((distance[candidate] / POSITION_TOLERANCE + turn[candidate] / ANGLE_TOLERANCE,
                          index, int(same[candidate])))

    # one-to-one, closest pairs first
    pairs.sort()
    taken_reference, taken_measured, matched = set(), set(), []
    for _, index, other in pairs:
        if index not in taken_reference and other not in taken_measured:
            taken_reference.add(index)
            taken_measured.add(other)
            matched.append((index, other))
    return matched


def score(reference, measured):
    matched = match(reference, measured)
    total_bytes = close_bytes = 0
    if measured["descriptor"].shape[1] == 128:
        for index, other in matched:
            difference = np.abs(reference["descriptor"][index] - measured["descriptor"][other])
            total_bytes += difference.size
            close_bytes += int(np.count_nonzero(difference <= BYTE_TOLERANCE))
    return {
        "reference": len(reference["x"]),
        "measured": len(measured["x"]),
        "found": len(matched),
        "extra": len(measured["x"]) - len(matched),
        "bytes": total_bytes,
        "close_bytes": close_bytes,
    }


def ratio(numerator, denominator, empty):
    return numerator / denominator if denominator else empty


def report(name, tally):
    found = ratio(tally["found"], tally["reference"], 1.0)
    extra = ratio(tally["extra"], tally["reference"], 0.0 if tally["extra"] == 0 else 1.0)
    close = ratio(tally["close_bytes"], tally["bytes"], 1.0)
    print(f"{name:40s} reference {tally['reference']:6d} measured {tally['measured']:6d} "
          f"found {100 * found:6.2f}% extra {100 * extra:6.2f}% bytes within 1 {100 * close:6.2f}%")
    return found, extra, close


def read_dump(path, record_bytes):
    # One record a line, 32-bit words in hexadecimal, word 0 first.
    lines = pathlib.Path(path).read_text().split("\n")
    words = [[int(word, 16) for word in line.split()] for line in lines if line.strip()]
    if any(len(record) * 4 != record_bytes for record in words):
        raise ValueError(f"{path} holds a line that is not one {record_bytes}-byte record")
    return np.array(words, dtype="<u4").reshape(-1, record_bytes // 4).view(np.uint8)


def check_known_scales(settings):
    pixels, maxval = read_pgm(BLOB_SCENE)
    records, _ = sift_double.run_frame(pixels, maxval, settings)
    passed = True
    for cx, cy, sigma in WIDE_BLOBS:
        if sigma < BLOB_SMALLEST:
            continue
        best = None
        for record in records:
            distance = np.hypot(record["x"] - cx, record["y"] - cy)
            if best is None or distance < best[0]:
                best = (distance, record)
        distance, record = best
        found = 1.6 * 2.0 ** (record["scale"] / 3.0 + 1.0 / 6.0) * 2 ** record["octave"]
        error = found / sigma - 1.0
        ok = distance <= BLOB_POSITION * sigma and abs(error) <= BLOB_SCALE
        passed &= ok
        print(f"{'pass' if ok else 'FAIL'} blob sigma {sigma:5.1f}: keypoint {distance:.3f} pixels "
              f"away in octave {record['octave']}, scale error {100 * error:+.1f}%")
    return passed


def check_pool(pool, tallies):
    total = dict.fromkeys(TALLY_FIELDS, 0)
    for tally in tallies:
        for key in total:
            total[key] += tally[key]
    found, extra, close = report(pool, total)
    misses = []
    if total["reference"] == 0:
        return [f"{pool}: the double model found no keypoints to compare"]
    if found < FOUND_TARGET:
        misses.append(f"{pool}: found {100 * found:.2f}% is below {100 * FOUND_TARGET:.0f}%")
    if extra > EXTRA_TARGET:
        misses.append(f"{pool}: extra {100 * extra:.2f}% is above {100 * EXTRA_TARGET:.0f}%")
    if total["bytes"] and close < BYTES_TARGET:
        misses.append(f"{pool}: bytes within 1 {100 * close:.2f}% is below {100 * BYTES_TARGET:.0f}%")
    return misses


def main():
    parser = argparse.ArgumentParser(
        description="Compare keypoints of the bit-exact model or a ring dump with the double model.")
    parser.add_argument("--model-lib", default="build/model/libskr_model.so")
    parser.add_argument("--settings", default=str(CASES / "standard.set"))
    parser.add_argument("--records", help="ring dump of one scene, records in ring order")
    parser.add_argument("--dumps", help="folder of the testbench's ring dumps, SCENE.hex for each scene")
    parser.add_argument("--record-bytes", type=int, default=144, choices=(16, 144))
    parser.add_argument("scenes", nargs="*")
    args = parser.parse_args()

    try:
        settings = Settings.load(args.settings)
        blobs_found = check_known_scales(settings)
        scenes = args.scenes or sorted(str(path) for path in CASES.glob("*.pgm"))
        if not scenes:
            raise FileNotFoundError(f"no scenes in {CASES}")
        if args.records and len(scenes) != 1:
            raise ValueError("a ring dump goes with exactly one scene")
        if args.records and args.dumps:
            raise ValueError("--records and --dumps exclude each other")
        model = None if args.records or args.dumps else BitExactModel(args.model_lib)
        source = "RTL ring dumps" if args.records or args.dumps else "bit-exact model"
        print(f"records of the {source} against the double model")

        tallies = {}
        for scene in scenes:
            pixels, maxval = read_pgm(scene)
            reference, _ = sift_double.run_frame(pixels, maxval, settings)
            if args.records:
                data = np.frombuffer(pathlib.Path(args.records).read_bytes(), dtype=np.uint8)
                if data.size % args.record_bytes:
                    raise ValueError(f"{args.records} is not a whole number of records")
                measured = data.reshape(-1, args.record_bytes)
            elif args.dumps:
                measured = read_dump(pathlib.Path(args.dumps) / f"{pathlib.Path(scene).stem}.hex",
                                     args.record_bytes)
            else:
                model.run(scene, settings.registers)
                measured = model.records()
            fields = unpack(measured)
            if np.any(fields["flags"] & FLAG_CANDIDATE):
                raise ValueError(f"{scene}: candidate records carry no keypoints to compare")
            name = pathlib.Path(scene).name
            tallies[name] = score(reference_fields(reference), fields)
            report(name, tallies[name])
    except Exception as error:  # a check that cannot run fails
        print(f"FAIL accuracy could not run: {error}")
        return 1

    pools = {
        f"all scenes, {source}": list(tallies),
        f"without dense scenes, {source}": [name for name in tallies if not name.startswith(DENSE_PREFIX)],
    }
    misses = [] if blobs_found else ["the double model missed a blob of known scale"]
    for pool, names in pools.items():
        if names:
            misses += check_pool(pool, [tallies[name] for name in names])
        else:
            misses.append(f"{pool}: no scene in the pool")
    for miss in misses:
        print(f"FAIL {miss}")
    if not misses:
        print(f"accuracy of the {source}: every target met on both pools")
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
