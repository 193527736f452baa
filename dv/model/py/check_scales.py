#!/usr/bin/env python3
import argparse
import pathlib
import sys

import numpy as np
from scipy import ndimage

import sift_double
from cmodel import BitExactModel
from pgm import read_pgm
from settings import CASES, KERNEL_SUM, NUM_SCALES, Settings

DOUBLE_TOLERANCE = 1e-6  # LSB, rounding noise of two float64 sums
BIT_EXACT_TOLERANCE = 1.0  # LSB, two roundings of half an LSB each


def reference_scale(base, coefs):
    weights = np.asarray(coefs, dtype=np.float64) / KERNEL_SUM
    weights = np.concatenate([weights[:0:-1], weights])
    vertical = ndimage.correlate1d(base, weights, axis=0, mode="nearest")
    return ndimage.correlate1d(vertical, weights, axis=1, mode="nearest")


def compare(label, image, reference, tolerance):
    error = np.abs(image - reference)
    worst = float(error.max())
    if worst > tolerance + 1e-9:
        y, x = np.unravel_index(int(np.argmax(error)), error.shape)
        print(f"FAIL {label}: {np.count_nonzero(error > tolerance + 1e-9)} samples beyond "
              f"{tolerance} LSB, worst {worst:.6f} at x {x} y {y}")
        return False, worst
    return True, worst


def check_scene(scene, settings, model):
    pixels, maxval = read_pgm(scene)
    octaves = sift_double.build_octaves(pixels, maxval, settings)
    width, height = model.run(scene, settings.registers)
    name = pathlib.Path(scene).name
    passed = True
    worst_double = worst_exact = 0.0
    exact_base = None

    for octave in octaves:
        bank = 0 if octave.index == 0 else 1
        kernels = settings.kernels[bank]
        h, w = height >> octave.index, width >> octave.index
        exact = [model.gauss(octave.index, scale, w, h) for scale in range(NUM_SCALES)]

        # double model against SciPy on the double base
        for scale in range(NUM_SCALES):
            reference = reference_scale(octave.base, kernels[scale])
            ok, worst = compare(f"{name} octave {octave.index} scale {scale} double model",
                                octave.gauss[scale], reference, DOUBLE_TOLERANCE)
            passed &= ok
            worst_double = max(worst_double, worst)

        # bit-exact model against SciPy on its own base
        if octave.index == 0:
            exact_base = sift_double.input_base(pixels, maxval)
        for scale in range(NUM_SCALES):
            reference = reference_scale(exact_base, kernels[scale])
            ok, worst = compare(f"{name} octave {octave.index} scale {scale} bit-exact model",
                                exact[scale].astype(np.float64), reference, BIT_EXACT_TOLERANCE)
            passed &= ok
            worst_exact = max(worst_exact, worst)
        next_h, next_w = height >> (octave.index + 1), width >> (octave.index + 1)
        exact_base = exact[3][0:2 * next_h:2, 0:2 * next_w:2].astype(np.float64)

    print(f"{'pass' if passed else 'FAIL'} {name}: {len(octaves)} octaves, worst double "
          f"{worst_double:.2e} LSB, worst bit-exact {worst_exact:.3f} LSB")
    return passed


def main():
    parser = argparse.ArgumentParser(
        description="Check the scale images of both models against SciPy's filters.")
    parser.add_argument("--model-lib", default="build/model/libskr_model.so")
    parser.add_argument("--settings", default=str(CASES / "standard.set"))
    parser.add_argument("scenes", nargs="*")
    args = parser.parse_args()

    try:
        settings = Settings.load(args.settings)
        model = BitExactModel(args.model_lib)
        scenes = args.scenes or sorted(str(path) for path in CASES.glob("*.pgm"))
        if not scenes:
            raise FileNotFoundError(f"no scenes in {CASES}")
        results = [check_scene(scene, settings, model) for scene in scenes]
    except Exception as error:  # a check that cannot run fails
        print(f"FAIL check-scales could not run: {error}")
        return 1

    failed = results.count(False)
    print(f"check-scales: {len(results) - failed} of {len(results)} scenes pass")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
