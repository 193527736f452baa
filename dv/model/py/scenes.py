#!/usr/bin/env python3
import argparse
import filecmp
import pathlib
import sys
import tempfile

import numpy as np
from scipy import ndimage, optimize

from pgm import write_pgm
from settings import standard_kernels

CASES = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases"
FULL_SCALE = 255 << 8  # 8-bit white in base units


# DRAWING
def grid(height, width):
    return np.mgrid[0:height, 0:width].astype(np.float64)


def gaussian_blob(height, width, cx, cy, sigma, elongation=1.0, angle=0.0):
    y, x = grid(height, width)
    along = (x - cx) * np.cos(angle) + (y - cy) * np.sin(angle)
    across = -(x - cx) * np.sin(angle) + (y - cy) * np.cos(angle)
    major, minor = sigma * elongation, sigma / elongation
    return np.exp(-0.5 * ((along / major) ** 2 + (across / minor) ** 2))


def segment_distance(height, width, x0, y0, x1, y1):
    y, x = grid(height, width)
    dx, dy = x1 - x0, y1 - y0
    length2 = dx * dx + dy * dy
    t = np.clip(((x - x0) * dx + (y - y0) * dy) / length2, 0.0, 1.0)
    return np.hypot(x - (x0 + t * dx), y - (y0 + t * dy))


def stroke(height, width, x0, y0, x1, y1, thickness):
    distance = segment_distance(height, width, x0, y0, x1, y1)
    return np.clip(thickness / 2.0 + 0.5 - distance, 0.0, 1.0)


def polygon(height, width, vertices, supersample=4):
    # Supersampled point-in-polygon, so the edges are anti-aliased.
    offsets = (np.arange(supersample) + 0.5) / supersample - 0.5
    y, x = grid(height, width)
    coverage = np.zeros((height, width))
    count = len(vertices)
    for oy in offsets:
        for ox in offsets:
            px, py = x + ox, y + oy
            inside = np.zeros((height, width), dtype=bool)
            for index in range(count):
                xa, ya = vertices[index]
                xb, yb = vertices[(index + 1) % count]
                crosses = (ya > py) != (yb > py)
                with np.errstate(divide="ignore", invalid="ignore"):
                    xc = xa + (py - ya) * (xb - xa) / (yb - ya)
                inside ^= crosses & (px < xc)
            coverage += inside
    return coverage / supersample**2


def to_levels(image, maxval):
    return np.clip(np.floor(image * maxval + 0.5), 0, maxval).astype(np.int64)


def normalize(image):
    return (image - image.min()) / (image.max() - image.min())


# SCENES
def blobs(height, width, sigmas, cell):
    columns = width // cell
    places = [((index % columns) * cell + cell / 2.0 + 0.2,
               (index // columns) * cell + cell / 2.0 - 0.3, sigma)
              for index, sigma in enumerate(sigmas)]
    return blobs_at(height, width, places)


def blobs_at(height, width, places):
    # Blobs are slightly elongated so that their orientation histograms have
    # clear peaks. The known scale is the geometric mean of the two axes.
    image = np.full((height, width), 0.5)
    for index, (cx, cy, sigma) in enumerate(places):
        sign = 1.0 if index % 2 == 0 else -1.0
        image += 0.45 * sign * gaussian_blob(height, width, cx, cy, sigma, 1.15, 0.4 * index)
    return np.clip(image, 0.0, 1.0)


def corners(height, width, rng, count):
    image = np.full((height, width), 0.3)
    for _ in range(count):
        cx, cy = rng.uniform(0.15, 0.85) * width, rng.uniform(0.15, 0.85) * height
        size = rng.uniform(0.08, 0.2) * min(width, height)
        sides = int(rng.integers(3, 6))
        angle = rng.uniform(0, 2 * np.pi)
        steps = angle + np.sort(rng.uniform(0, 2 * np.pi, sides))
        vertices = [(cx + size * np.cos(a), cy + size * np.sin(a)) for a in steps]
        shade = rng.uniform(-0.3, 0.6)
        image += shade * polygon(height, width, vertices)
    return np.clip(image, 0.0, 1.0)


def checkerboard(height, width, square):
    y, x = np.mgrid[0:height, 0:width]
    return (((x // square) + (y // square)) % 2).astype(np.float64)


def strokes(height, width, rng, count):
    image = np.full((height, width), 0.8)
    for _ in range(count):
        x0, x1 = rng.uniform(0, width, 2)
        y0, y1 = rng.uniform(0, height, 2)
        thickness = rng.uniform(1.0, 5.0)
        image -= 0.6 * stroke(height, width, x0, y0, x1, y1, thickness)
    return np.clip(image, 0.0, 1.0)


def smooth_noise(height, width, rng, sigma):
    noise = rng.random((height, width))
    return normalize(ndimage.gaussian_filter(noise, sigma, mode="wrap"))


def cloud(height, width, rng):
    # Sum of octaves of smoothed noise, a rough 1/f texture.
    image = np.zeros((height, width))
    for level in range(6):
        sigma = 2.0**level
        image += sigma * (smooth_noise(height, width, rng, sigma) - 0.5)
    return normalize(image)


def mixed(height, width, rng):
    image = 0.5 * corners(height, width, rng, 8)
    image += 0.5 * strokes(height, width, rng, 6)
    sigmas = [2.0, 3.0, 4.5, 6.0]
    for index, sigma in enumerate(sigmas):
        cx = rng.uniform(0.2, 0.8) * width
        cy = rng.uniform(0.2, 0.8) * height
        image += (0.3 if index % 2 == 0 else -0.3) * gaussian_blob(height, width, cx, cy, sigma)
    return np.clip(image, 0.0, 1.0)


def border_blobs(height, width, stripe):
    # Blobs on the frame border and across every stripe boundary.
    image = np.full((height, width), 0.5)
    places = [(5.0, height / 2), (width - 6.0, height / 2), (width / 2, 5.0),
              (width / 2, height - 6.0), (5.0, 5.0), (width - 6.0, height - 6.0)]
    for boundary in range(stripe, width, stripe):
        places += [(boundary - 0.5, height / 3), (boundary - 1.0, 2 * height / 3),
                   (boundary, height / 2)]
    for index, (cx, cy) in enumerate(places):
        sign = 1.0 if index % 2 == 0 else -1.0
        image += 0.4 * sign * gaussian_blob(height, width, cx, cy, 2.2)
    return np.clip(image, 0.0, 1.0)


def extremum_pair(kernels, offset, span=40, reach=17, margin_floor=400.0):
    # Pixel pattern whose DoG has a maximum at level 1 in its centre and a
    # minimum at level 3 offset columns to the right. A linear program
    # widens the smallest margin of the 52 comparisons. The same pair on one
    # level has no solution, because each level is band-limited.
    taps = [np.concatenate([k[:0:-1], k]) / 65536.0 for k in np.asarray(kernels, dtype=np.float64)]
    dog_kernels = [np.outer(taps[s + 1], taps[s + 1]) - np.outer(taps[s], taps[s]) for s in range(5)]
    centre = span // 2
    first, second = (centre, centre), (centre, centre + offset)

    def response(level, y, x):
        row = np.zeros((span, span))
        row[y - 15:y + 16, x - 15:x + 16] = dog_kernels[level] * FULL_SCALE
        return row.ravel()

    rows, limits = [], []
    for dk in (-1, 0, 1):
        for dy in (-1, 0, 1):
            for dx in (-1, 0, 1):
                if dk == 0 and dy == 0 and dx == 0:
                    continue
                high = response(1, *first) - response(1 + dk, first[0] + dy, first[1] + dx)
                low = response(3 + dk, second[0] + dy, second[1] + dx) - response(3, *second)
                rows += [np.append(-high, 1.0), np.append(-low, 1.0)]
                limits += [0.0, 0.0]
    rows.append(np.append(-response(1, *first), 0.0))
    rows.append(np.append(response(3, *second), 0.0))
    limits += [-margin_floor, -margin_floor]

    y, x = np.mgrid[0:span, 0:span]
    near = (np.abs(y - centre) <= reach) & (np.abs(x - centre - offset / 2.0) <= reach)
    bounds = [(-0.5, 0.5) if inside else (0.0, 0.0) for inside in near.ravel()]
    cost = np.zeros(span * span + 1)
    cost[-1] = -1.0
    result = optimize.linprog(cost, A_ub=np.array(rows), b_ub=np.array(limits),
                              bounds=bounds + [(None, 1e5)])
    if result.status != 0 or result.x[-1] < 64.0:
        raise RuntimeError("no extremum pair pattern with a useful margin")
    return result.x[:-1].reshape(span, span)


def adjacent_pairs(height, width, kernels):
    # Each pattern puts its level-1 maximum on an even column, so both
    # candidates fall in one clock of the two-column detector.
    image = np.full((height, width), 0.5)
    for left, offset in ((4, 1), (68, 0)):
        pattern = extremum_pair(kernels, offset)
        span = pattern.shape[0]
        image[12:12 + span, left:left + span] += pattern
    return np.clip(image, 0.0, 1.0)


def dense(height, width, rng):
    # Blobs matched to level 1 on a jittered 7-pixel grid, 13 to 38
    # candidates per 64 x 32 tile, well past the tile cap.
    radius = 10
    image = np.pad(np.full((height, width), 0.5), radius)
    dy, dx = np.mgrid[-radius:radius + 1, -radius:radius + 1].astype(np.float64)
    for cy in range(3, height, 7):
        for cx in range(3, width, 7):
            jx, jy = rng.uniform(-0.5, 0.5, 2)
            sign = 1.0 if rng.random() < 0.5 else -1.0
            blob = np.exp(-((dx - jx) ** 2 + (dy - jy) ** 2) / (2.0 * 2.4**2))
            image[cy:cy + 2 * radius + 1, cx:cx + 2 * radius + 1] += 0.3 * sign * blob
    return np.clip(image[radius:-radius, radius:-radius], 0.0, 1.0)


def pyramid(height, width, rng, places):
    # Mixed detail under large blobs, so that every octave holds keypoints.
    image = 0.6 * mixed(height, width, rng) + 0.2
    for index, (cx, cy, sigma) in enumerate(places):
        sign = 1.0 if index % 2 == 0 else -1.0
        image += 0.35 * sign * gaussian_blob(height, width, cx, cy, sigma, 1.15, 0.4 * index)
    return np.clip(image, 0.0, 1.0)


def diagonal_valley(height, width):
    # Level along every anti-diagonal, so a lattice of whole-pixel spacing
    # sees du = dv in every cell.
    y, x = grid(height, width)
    return (40.0 + np.abs(x + y - (width - 1))) / 255.0


def rotated(image, degrees):
    turned = ndimage.rotate(image, degrees, reshape=False, order=3, mode="reflect")
    return np.clip(turned, 0.0, 1.0)


def rescaled(image, factor, height, width):
    zoomed = np.clip(ndimage.zoom(image, factor, order=3, mode="reflect"), 0.0, 1.0)
    top = (zoomed.shape[0] - height) // 2
    left = (zoomed.shape[1] - width) // 2
    return zoomed[top:top + height, left:left + width]


# SCENE LIST
WIDE_BLOBS = [(64.2 + 128.0 * index, 63.7, sigma)
              for index, sigma in enumerate([2.0, 2.5, 3.2, 4.0, 5.0, 6.4, 8.0, 10.0])]
WIDE_BLOBS += [(128.3 + 256.0 * index, 191.6, sigma)
               for index, sigma in enumerate([12.8, 16.0, 20.0, 25.0])]

SMALL_OCTAVE_BLOBS = [(14.3, 12.7, 2.5), (46.6, 60.2, 3.2), (78.2, 10.4, 4.0), (118.7, 58.3, 5.0),
                      (20.4, 50.1, 6.4), (100.2, 22.3, 8.0), (60.2, 35.6, 13.0)]
TALL_OCTAVE_BLOBS = [(14.3, 12.7, 2.5), (46.6, 76.2, 3.2), (78.2, 10.4, 4.0), (118.7, 70.3, 5.0),
                     (20.4, 60.1, 6.4), (60.2, 43.6, 20.0)]
PYRAMID_BLOBS = [(56.3, 160.2, 17.0), (150.6, 168.7, 19.0), (240.2, 150.3, 21.0), (330.4, 162.2, 18.0),
                 (120.4, 60.2, 14.0), (270.5, 54.6, 11.0)]


def scene_list():
    scenes = {}

    scenes["flat_64x64"] = (np.full((64, 64), 0.5), 255)
    scenes["blobs_256x128"] = (blobs(128, 256, [2.0, 2.5, 3.2, 4.0, 5.0, 6.4, 8.0, 10.0], 64), 255)
    scenes["corners_128x128"] = (corners(128, 128, np.random.default_rng(11), 10), 255)
    scenes["checker_64x64"] = (checkerboard(64, 64, 10), 255)
    scenes["checker10_128x64"] = (checkerboard(64, 128, 8), 1023)
    scenes["strokes_256x128"] = (strokes(128, 256, np.random.default_rng(12), 14), 255)
    scenes["noise_128x128"] = (smooth_noise(128, 128, np.random.default_rng(13), 2.0), 255)
    scenes["noise10_128x128"] = (smooth_noise(128, 128, np.random.default_rng(14), 1.5), 1023)
    scenes["border_256x64"] = (border_blobs(64, 256, 64), 255)
    scenes["border_640x64"] = (border_blobs(64, 640, 64), 255)
    scenes["adjacent_128x64"] = (adjacent_pairs(64, 128, standard_kernels()[0]), 255)
    scenes["dense_128x64"] = (dense(64, 128, np.random.default_rng(15)), 255)

    base = mixed(256, 256, np.random.default_rng(16))
    scenes["mixed_256x256"] = (base, 255)
    scenes["mixed_rot30_256x256"] = (rotated(base, 30.0), 255)
    scenes["mixed_rot90_256x256"] = (np.rot90(base).copy(), 255)
    scenes["mixed_zoom075_192x192"] = (rescaled(base, 0.75, 192, 192), 255)
    scenes["mixed_zoom125_240x240"] = (rescaled(base[24:232, 24:232], 1.25, 240, 240), 255)

    scenes["blobs_1024x256"] = (blobs_at(256, 1024, WIDE_BLOBS), 255)
    scenes["cloud_1024x256"] = (cloud(256, 1024, np.random.default_rng(17)), 255)
    scenes["cloud10_1024x256"] = (cloud(256, 1024, np.random.default_rng(18)), 1023)
    scenes["dense_1024x256"] = (dense(256, 1024, np.random.default_rng(19)), 255)

    # Odd-height last octaves: 16x9 (no candidate fits), 16x11 and 48x27.
    scenes["blobs_128x72"] = (blobs_at(72, 128, SMALL_OCTAVE_BLOBS), 255)
    scenes["blobs_128x88"] = (blobs_at(88, 128, TALL_OCTAVE_BLOBS), 255)
    scenes["pyramid_384x216"] = (pyramid(216, 384, np.random.default_rng(22), PYRAMID_BLOBS), 255)
    scenes["dense_1024x88"] = (dense(88, 1024, np.random.default_rng(20)), 255)
    scenes["valley_96x96"] = (diagonal_valley(96, 96), 255)
    return scenes


def write_scenes(folder):
    folder.mkdir(parents=True, exist_ok=True)
    for name, (image, maxval) in scene_list().items():
        height, width = image.shape
        assert width % 16 == 0 and height % 8 == 0 and width >= 64 and height >= 64, name
        write_pgm(folder / f"{name}.pgm", to_levels(image, maxval), maxval)


def main():
    parser = argparse.ArgumentParser(description="Write the test scenes.")
    parser.add_argument("--out", type=pathlib.Path, default=CASES)
    parser.add_argument("--check", action="store_true",
                        help="compare freshly generated scenes with those in --out")
    args = parser.parse_args()

    if not args.check:
        write_scenes(args.out)
        return 0

    with tempfile.TemporaryDirectory() as scratch:
        fresh = pathlib.Path(scratch)
        write_scenes(fresh)
        failed = False
        for path in sorted(fresh.glob("*.pgm")):
            committed = args.out / path.name
            if not committed.exists() or not filecmp.cmp(path, committed, shallow=False):
                print(f"scenes: {committed} differs from its generator")
                failed = True
        return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
