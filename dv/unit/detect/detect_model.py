#!/usr/bin/env python3

import argparse
import pathlib

import numpy as np

NUM_SCALES = 6
NUM_DOG = 5
GAUSS_MARGIN = 40
BORDER = 5
BOX = 5

# name, octave, frame width, frame height, stripe width, contrast
PASSES = [
    ("mixed", 0, 136, 28, 64, 40),
    ("dense", 1, 64, 20, 64, 0),
    ("wide", 3, 520, 14, 512, 25),
]


def plant_pairs(dog, rng, level_pairs, height, width):
    """Rows shaped 0, +a, -a, 0 that give a maximum and a minimum in one pair."""
    for _ in range(6):
        y = int(rng.integers(BORDER, height - BORDER))
        m = int(rng.integers(BORDER + 1, width - BORDER - 3)) & ~1
        amp = int(rng.integers(60, 400))
        dog[:, y - 2:y + 3, m - 2:m + 4] = 0
        for level in level_pairs:
            dog[level, y, m] = amp
            dog[level, y, m + 1] = -amp
        if len(level_pairs) > 1:
            dog[level_pairs[1], y, m] = -amp
            dog[level_pairs[1], y, m + 1] = amp


def make_dog(kind, rng, height, ext_w, x_shift, contrast):
    """DoG levels over the extended columns, column index x + x_shift."""
    width = ext_w - x_shift
    if kind == "dense":
        return rng.integers(-40, 41, size=(NUM_DOG, height, ext_w))
    yy, xx = np.mgrid[0:height, 0:ext_w]
    dog = np.zeros((NUM_DOG, height, ext_w))
    for level in range(NUM_DOG):
        for _ in range(6):
            cy, cx = rng.uniform(0, height), rng.uniform(0, ext_w)
            sigma = rng.uniform(2.0, 6.0)
            amp = rng.uniform(-900, 900)
            dog[level] += amp * np.exp(-((yy - cy) ** 2 + (xx - cx) ** 2) / (2 * sigma ** 2))
    dog = np.rint(dog + rng.normal(0, 2.0, dog.shape)).astype(np.int64)

    # Ties and a noisy block with many neighbouring extrema.
    dog[:, 1:height - 1, x_shift + 20:x_shift + 26] = 7
    y0 = height // 3
    dog[:, y0:y0 + 8, x_shift + 30:x_shift + 50] = rng.integers(
        -200, 201, size=(NUM_DOG, 8, 20))

    # Single extrema on the border, the stripe edges and the interior.
    spots = [(BORDER, BORDER), (BORDER - 1, BORDER + 3), (height - BORDER - 1, width - BORDER - 1),
             (height - BORDER, width - BORDER - 3), (BORDER + 3, 63), (BORDER + 4, 64),
             (BORDER + 5, 62), (BORDER + 6, 65), (BORDER + 2, width - BORDER)]
    for y, x in spots:
        if 2 <= y < height - 2 and 2 <= x < width - 2:
            level = int(rng.integers(1, 4))
            dog[level - 1:level + 2, y - 1:y + 2, x + x_shift - 1:x + x_shift + 2] = 0
            dog[level, y, x + x_shift] = int(rng.choice([-1, 1])) * int(rng.integers(80, 500))

    # Extrema just below and just above the contrast threshold.
    for index in range(8):
        y = int(rng.integers(BORDER, height - BORDER))
        x = int(rng.integers(BORDER, width - BORDER))
        level = int(rng.integers(1, 4))
        amp = contrast // 2 + (index & 1)
        dog[level - 1:level + 2, y - 1:y + 2, x + x_shift - 1:x + x_shift + 2] = 0
        dog[level, y, x + x_shift] = amp if index & 2 else -amp

    plant_pairs(dog[:, :, x_shift:], rng, [2], height, width)
    plant_pairs(dog[:, :, x_shift:], rng, [1, 3], height, width)
    return dog


def scale_images(dog, rng):
    """Scales whose differences are the DoG levels, inside 16 bits."""
    base = rng.integers(20000, 30000, size=dog.shape[1:])
    scales = [base]
    for level in range(NUM_DOG):
        scales.append(scales[-1] + dog[level])
    scales = np.stack(scales)
    assert scales.min() >= 0 and scales.max() < 65536
    return scales


def candidates(scales, octave, width, height, stripe_w, contrast, x_shift):
    """Candidate records in pass order: stripe, then y, then x, then level."""
    frame = scales[:, :, x_shift:x_shift + width].astype(np.int64)
    dog = frame[1:] - frame[:-1]
    found = []
    for y in range(BORDER, height - BORDER):
        for x in range(BORDER, width - BORDER):
            for level in (1, 2, 3):
                centre = dog[level, y, x]
                if 2 * abs(int(centre)) <= contrast:
                    continue
                cube = dog[level - 1:level + 2, y - 1:y + 2, x - 1:x + 2].reshape(-1)
                others = np.delete(cube, 13)
                if not (np.all(centre > others) or np.all(centre < others)):
                    continue
                box = np.zeros((BOX, BOX, BOX), dtype=np.int64)
                for box_level in range(BOX):
                    source = level - 2 + box_level
                    if 0 <= source < NUM_DOG:
                        box[box_level] = dog[source, y - 2:y + 3, x - 2:x + 3]
                found.append((x // stripe_w, y, x, level, octave, box))
    found.sort(key=lambda c: c[:4])
    return found


def pack_pair(sos, eos, sol, eol, x0, xe, row, col, samples):
    word = 0
    for scale in reversed(range(NUM_SCALES)):
        for lane in (1, 0):
            word = (word << 16) | int(samples[scale][lane])
    head = (sos << 53) | (eos << 52) | (sol << 51) | (eol << 50) | (x0 << 38) | (xe << 26)
    head |= ((row & 0x1FFF) << 13) | (col & 0x1FFF)
    return (head << 192) | word


def pack_cand(octave, level, y, x, box):
    word = 0
    for value in reversed(box.reshape(-1)):
        word = (word << 17) | (int(value) & 0x1FFFF)
    head = (octave << 26) | (level << 24) | (y << 12) | x
    return (head << (17 * BOX ** 3)) | word


def main():
    parser = argparse.ArgumentParser(
        description="Scale stream and expected candidates of the detector unit test")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    args.out.mkdir(parents=True, exist_ok=True)

    pass_lines, stream_lines, expect_lines = [], [], []
    for kind, octave, width, height, stripe_w, contrast in PASSES:
        x_shift = GAUSS_MARGIN
        ext_w = width + stripe_w + 2 * GAUSS_MARGIN
        scales = scale_images(make_dog(kind, rng, height, ext_w, x_shift, contrast), rng)

        pairs = 0
        for x0 in range(0, width, stripe_w):
            xe = min(x0 + stripe_w, width)
            for row in range(height):
                cols = list(range(x0 - GAUSS_MARGIN, xe + GAUSS_MARGIN, 2))
                for index, col in enumerate(cols):
                    samples = scales[:, row, col + x_shift:col + x_shift + 2]
                    stream_lines.append("%062x" % pack_pair(
                        int(row == 0 and index == 0), int(row == height - 1 and index == len(cols) - 1),
                        int(index == 0), int(index == len(cols) - 1), x0, xe, row, col, samples))
                    pairs += 1

        found = candidates(scales, octave, width, height, stripe_w, contrast, x_shift)
        for _, y, x, level, octv, box in found:
            expect_lines.append("%0539x" % pack_cand(octv, level, y, x, box))
        multi = len({(c[1], c[2] // 2) for c in found})
        pass_lines.append("%d %d %d %d %d %d" % (octave, width, height, contrast, pairs, len(found)))
        print("%-6s octave %d %dx%d stripe %d: %d pairs, %d candidates, %d pairs with candidates"
              % (kind, octave, width, height, stripe_w, pairs, len(found), multi))

    (args.out / "passes.txt").write_text("\n".join(pass_lines) + "\n")
    (args.out / "stream.hex").write_text("\n".join(stream_lines) + "\n")
    (args.out / "expect.hex").write_text("\n".join(expect_lines) + "\n")


if __name__ == "__main__":
    main()
