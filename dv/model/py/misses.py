#!/usr/bin/env python3
import argparse
import collections
import ctypes
import pathlib
import sys
import types

import numpy as np

import accuracy
import sift_double
from cmodel import BitExactModel
from pgm import read_pgm
from settings import CASES, NUM_SCALES, Settings

OUTCOMES = ("accepted", "contrast", "edge", "singular", "unstable")


# MODEL ACCESS
def model_dog(model, octave, width, height):
    gauss = np.stack([model.gauss(octave, scale, width >> octave, height >> octave)
                      for scale in range(NUM_SCALES)])
    return gauss[1:] - gauss[:-1]


def snapshot(dog, x, y, level):
    box = np.zeros((5, 5, 5), dtype=np.int64)
    for index in range(5):
        if 0 <= level - 2 + index <= 4:
            box[index] = dog[level - 2 + index, y - 2:y + 3, x - 2:x + 3]
    return box


def model_refine(model, box, candidate, octave, settings):
    y, x, level = candidate
    values = (ctypes.c_int * box.size)(*(int(value) for value in box.ravel()))
    fields = (ctypes.c_int * 9)()
    edge_ratio = int(round(settings.edge_ratio * 16))
    outcome = model.lib.skr_model_refine(values, x, y, level, octave, settings.contrast, edge_ratio, fields)
    refined = (fields[0] / 4096.0 / 2.0**octave, fields[1] / 4096.0 / 2.0**octave)
    return OUTCOMES[outcome], refined


# CAUSES
# Each cause is a category for the summary and a detail for the keypoint's line.
def detector_cause(dog, candidate, contrast):
    y, x, level = candidate
    centre = dog[level, y, x]
    around = np.delete(dog[level - 1:level + 2, y - 1:y + 2, x - 1:x + 2].ravel(), 13)
    beyond = around > centre if centre > 0 else around < centre
    if np.any(beyond):
        return "not an extremum of the model's DoG"
    if np.any(around == centre):
        return "equal to a neighbour in the model's DoG"
    if 2 * abs(int(centre)) <= contrast:
        return "below the pre-threshold in the model's DoG"
    return None


def record_cause(measured, keypoint, refined):
    same = np.nonzero(measured["octave"] == keypoint["octave"])[0]
    distance = np.hypot(measured["x"][same] - keypoint["xo"], measured["y"][same] - keypoint["yo"])
    in_place = same[distance <= accuracy.POSITION_TOLERANCE]
    if len(in_place):
        turn = np.abs((measured["angle"][in_place] - np.degrees(keypoint["angle"]) + 180.0) % 360.0 - 180.0)
        return "model record in place at another angle", f"{turn.min():.1f} degrees off"
    offset = np.hypot(refined[0] - keypoint["xo"], refined[1] - keypoint["yo"])
    if offset > accuracy.POSITION_TOLERANCE:
        return "model refines it elsewhere", f"{offset:.3f} samples away"
    return "model refines it in place but writes no record there", "tile cap or no orientation peak"


def explain(model, settings, keypoint, dog, octave, measured):
    candidate = keypoint["detected"]
    cause = detector_cause(dog, candidate, settings.contrast)
    if cause:
        return cause, ""

    # A real-arithmetic fit on the model's own DoG separates the refiner's
    # arithmetic from the rounding of the scale images.
    outcome, refined = model_refine(model, snapshot(dog, candidate[1], candidate[0], candidate[2]), candidate,
                                    octave, settings)
    real = types.SimpleNamespace(index=octave, dog=dog.astype(np.float64))
    reason, _ = sift_double.refine(real, candidate, settings.contrast, settings.edge_ratio)
    real_note = f"a real fit on the model's DoG: {reason or 'accepted'}"
    if outcome != "accepted":
        return f"model refiner: {outcome}", real_note
    category, detail = record_cause(measured, keypoint, refined)
    return category, f"{detail}, {real_note}"


def main():
    parser = argparse.ArgumentParser(
        description="Explain each keypoint of the double model that the bit-exact model misses.")
    parser.add_argument("--model-lib", default="build/model/libskr_model.so")
    parser.add_argument("--settings", default=str(CASES / "standard.set"))
    parser.add_argument("scenes", nargs="*")
    args = parser.parse_args()

    try:
        settings = Settings.load(args.settings)
        model = BitExactModel(args.model_lib)
        model.lib.skr_model_refine.argtypes = [ctypes.POINTER(ctypes.c_int)] + [ctypes.c_int] * 6 + \
            [ctypes.POINTER(ctypes.c_int)]
        scenes = args.scenes or sorted(str(path) for path in CASES.glob("*.pgm"))
        if not scenes:
            raise FileNotFoundError(f"no scenes in {CASES}")

        causes = collections.Counter()
        for scene in scenes:
            pixels, maxval = read_pgm(scene)
            reference, _ = sift_double.run_frame(pixels, maxval, settings)
            width, height = model.run(scene, settings.registers)
            measured = accuracy.unpack(model.records())
            matched = {index for index, _ in accuracy.match(accuracy.reference_fields(reference), measured)}

            # one line a keypoint, however many of its peaks were missed
            missed = collections.OrderedDict()
            for index, record in enumerate(reference):
                if index not in matched:
                    missed.setdefault((record["octave"], record["detected"]), record)
            dogs = {}
            for (octave, candidate), record in missed.items():
                if octave not in dogs:
                    dogs[octave] = model_dog(model, octave, width, height)
                category, detail = explain(model, settings, record, dogs[octave], octave, measured)
                causes[category] += 1
                y, x, level = candidate
                offset = " ".join(f"{value:+.3f}" for value in record["offset"])
                print(f"{pathlib.Path(scene).name} octave {octave} candidate ({x}, {y}) level {level}, "
                      f"double offset {offset}: {category}{', ' if detail else ''}{detail}")
    except Exception as error:  # a check that cannot run fails
        print(f"FAIL misses could not run: {error}")
        return 1

    for cause, count in causes.most_common():
        print(f"{count:5d} keypoints: {cause}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
