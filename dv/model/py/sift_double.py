#!/usr/bin/env python3
import argparse
import sys

import numpy as np

from pgm import read_pgm
from settings import NUM_SCALES, KERNEL_SUM, Settings

REACH = 15
BORDER = 5
TILE_W = 64
TILE_H = 32
TILE_CAP = 16


# OCTAVE BASE
def input_base(pixels, maxval):
    if maxval == 255:
        return (pixels & 0xFF).astype(np.float64) * 256.0
    return (pixels & 0x3FF).astype(np.float64) * 64.0


def kernel_taps(coefs):
    taps = np.asarray(coefs, dtype=np.float64) / KERNEL_SUM
    return np.concatenate([taps[:0:-1], taps])


# SCALE IMAGES
def filter_vertical(image, taps):
    padded = np.pad(image, ((REACH, REACH), (0, 0)), mode="edge")
    height = image.shape[0]
    out = np.zeros_like(image)
    for index, tap in enumerate(taps):
        if tap != 0.0:
            out += tap * padded[index:index + height, :]
    return out


def filter_horizontal(image, taps):
    padded = np.pad(image, ((0, 0), (REACH, REACH)), mode="edge")
    width = image.shape[1]
    out = np.zeros_like(image)
    for index, tap in enumerate(taps):
        if tap != 0.0:
            out += tap * padded[:, index:index + width]
    return out


def scale_images(base, kernels):
    gauss = np.empty((NUM_SCALES,) + base.shape)
    for scale in range(NUM_SCALES):
        taps = kernel_taps(kernels[scale])
        gauss[scale] = filter_horizontal(filter_vertical(base, taps), taps)
    return gauss


class Octave:
    def __init__(self, index, base, kernels):
        self.index = index
        self.base = base
        self.height, self.width = base.shape
        self.gauss = scale_images(base, kernels)
        self.dog = self.gauss[1:] - self.gauss[:-1]


def build_octaves(pixels, maxval, settings):
    height, width = pixels.shape
    octaves = []
    base = input_base(pixels, maxval)
    for index in range(settings.octaves):
        if index > 0:
            previous = octaves[-1].gauss[3]
            base = previous[0:2 * (height >> index):2, 0:2 * (width >> index):2].copy()
        bank = 0 if index == 0 else 1
        octaves.append(Octave(index, base, settings.kernels[bank]))
    return octaves


# CANDIDATES
def find_candidates(octave, contrast):
    dog = octave.dog
    height, width = octave.height, octave.width
    if height < 2 * BORDER + 1 or width < 2 * BORDER + 1:
        return []
    rows = slice(BORDER, height - BORDER)
    cols = slice(BORDER, width - BORDER)
    found = []
    for level in (1, 2, 3):
        centre = dog[level, rows, cols]
        above = np.full(centre.shape, -np.inf)
        below = np.full(centre.shape, np.inf)
        for dk in (-1, 0, 1):
            for dy in (-1, 0, 1):
                for dx in (-1, 0, 1):
                    if dk == 0 and dy == 0 and dx == 0:
                        continue
                    near = dog[level + dk,
                               BORDER + dy:height - BORDER + dy,
                               BORDER + dx:width - BORDER + dx]
                    above = np.maximum(above, near)
                    below = np.minimum(below, near)
        extremum = (centre > above) | (centre < below)
        strong = 2.0 * np.abs(centre) > contrast
        for y, x in zip(*np.nonzero(extremum & strong)):
            found.append((int(y) + BORDER, int(x) + BORDER, level))
    found.sort()
    return found


def candidate_records(octave, contrast):
    records = []
    for y, x, level in find_candidates(octave, contrast):
        value = octave.dog[level, y, x]
        records.append({
            "octave": octave.index, "level": level, "x": x, "y": y,
            "response": value, "minimum": value < 0,
        })
    return records


def candidate_order(records):
    return sorted(records, key=lambda r: (r["octave"], r["y"], r["x"], r["level"]))


# REFINER
SINGULAR_RATIO = 2.0**-20
REJECT_SINGULAR = "singular"
REJECT_UNSTABLE = "unstable"
REJECT_CONTRAST = "contrast"
REJECT_EDGE = "edge"


def fit(dog, x, y, k):
    def d(dx, dy, dk):
        return dog[k + dk, y + dy, x + dx]

    def cross(first, second):
        plus, minus = np.add(first, second), np.subtract(first, second)
        return 0.25 * (d(*plus) - d(*minus) - d(*-minus) + d(*-plus))

    axes = np.eye(3, dtype=int)
    centre = d(0, 0, 0)
    gradient = np.array([0.5 * (d(*axis) - d(*-axis)) for axis in axes])
    hessian = np.array([[d(*axes[a]) + d(*-axes[a]) - 2.0 * centre if a == b
                         else cross(axes[a], axes[b]) for b in range(3)] for a in range(3)])

    largest = np.abs(hessian).max()
    if abs(np.linalg.det(hessian)) <= SINGULAR_RATIO * largest**3:
        return None
    offset = -np.linalg.solve(hessian, gradient)
    return centre, gradient, hessian, offset


def refine(octave, candidate, contrast, edge_ratio):
    y, x, k = candidate
    detected = octave.dog[k, y, x]
    result = fit(octave.dog, x, y, k)
    if result is None:
        return REJECT_SINGULAR, None

    relocated = False
    move = np.where(result[3] > 0.5, 1, np.where(result[3] < -0.5, -1, 0))
    if np.any(move):
        relocated = True
        x, y, k = x + int(move[0]), y + int(move[1]), k + int(move[2])
        if not 1 <= k <= 3:
            return REJECT_UNSTABLE, None
        result = fit(octave.dog, x, y, k)
        if result is None:
            return REJECT_SINGULAR, None
        if np.any(np.abs(result[3]) > 0.5):
            return REJECT_UNSTABLE, None

    centre, gradient, hessian, offset = result
    response = centre + 0.5 * float(gradient @ offset)
    if abs(response) < contrast:
        return REJECT_CONTRAST, None
    trace = hessian[0, 0] + hessian[1, 1]
    spatial_det = hessian[0, 0] * hessian[1, 1] - hessian[0, 1] ** 2
    if not (spatial_det > 0 and edge_ratio * trace**2 < (edge_ratio + 1.0) ** 2 * spatial_det):
        return REJECT_EDGE, None

    return None, {
        "octave": octave.index, "level": k, "x_f": x, "y_f": y,
        "detected": candidate, "offset": offset,
        "xo": x + offset[0], "yo": y + offset[1], "scale": k + offset[2],
        "response": response, "minimum": detected < 0, "relocated": relocated,
    }


# SELECTION
def tile_of(candidate):
    y, x, _ = candidate
    return (y // TILE_H, x // TILE_W)


def select(keypoints, budget):
    by_tile = {}
    for order, keypoint in enumerate(keypoints):
        by_tile.setdefault(tile_of(keypoint["detected"]), []).append(order)
    kept = set()
    for members in by_tile.values():
        if budget == 0:
            kept.update(members[:TILE_CAP])
        else:
            ranked = sorted(members, key=lambda m: (-abs(keypoints[m]["response"]), m))
            kept.update(ranked[:budget])
    return [keypoint for order, keypoint in enumerate(keypoints) if order in kept]


# LATTICE SAMPLING
def sample(image, px, py):
    height, width = image.shape
    ix, iy = np.floor(px), np.floor(py)
    fx, fy = px - ix, py - iy
    x0 = np.clip(ix, 0, width - 1).astype(int)
    x1 = np.clip(ix + 1, 0, width - 1).astype(int)
    y0 = np.clip(iy, 0, height - 1).astype(int)
    y1 = np.clip(iy + 1, 0, height - 1).astype(int)
    top = (1.0 - fx) * image[y0, x0] + fx * image[y0, x1]
    bottom = (1.0 - fx) * image[y1, x0] + fx * image[y1, x1]
    return (1.0 - fy) * top + fy * bottom


def cell_gradients(samples):
    # samples[i, j], i along the first lattice axis
    du = samples[1:, :-1] + samples[1:, 1:] - samples[:-1, :-1] - samples[:-1, 1:]
    dv = samples[:-1, 1:] + samples[1:, 1:] - samples[:-1, :-1] - samples[1:, :-1]
    return du, dv


def scale_sigma(scale):
    return 1.6 * 2.0 ** (scale / 3.0)


# ORIENTATION
ORI_POINTS = 11
ORI_BINS = 36


def orientation_histogram(octave, keypoint):
    spacing = 0.9 * scale_sigma(keypoint["scale"])
    steps = (np.arange(ORI_POINTS) - 5) * spacing
    px = keypoint["xo"] + steps[:, None] + 0.0 * steps[None, :]
    py = keypoint["yo"] + 0.0 * steps[:, None] + steps[None, :]
    du, dv = cell_gradients(sample(octave.gauss[keypoint["level"]], px, py))

    u = np.arange(ORI_POINTS - 1) - 4.5
    radius2 = u[:, None] ** 2 + u[None, :] ** 2
    weight = np.where(radius2 <= 25.0, np.exp(-0.18 * radius2), 0.0)
    magnitude = np.hypot(du, dv) * weight
    angle = np.mod(np.arctan2(dv, du), 2.0 * np.pi)

    position = angle * ORI_BINS / (2.0 * np.pi)
    lower = np.floor(position)
    fraction = position - lower
    lower = lower.astype(int) % ORI_BINS
    histogram = np.zeros(ORI_BINS)
    np.add.at(histogram, lower.ravel(), (magnitude * (1.0 - fraction)).ravel())
    np.add.at(histogram, ((lower + 1) % ORI_BINS).ravel(), (magnitude * fraction).ravel())
    return np.roll(histogram, 1) + 2.0 * histogram + np.roll(histogram, -1)


def orientation_peaks(smoothed):
    largest = smoothed.max()
    angles = []
    for k in range(ORI_BINS):
        left, centre, right = smoothed[k - 1], smoothed[k], smoothed[(k + 1) % ORI_BINS]
        if centre > left and centre >= right and 5.0 * centre >= 4.0 * largest:
            delta = (right - left) / (2.0 * (2.0 * centre - left - right))
            angles.append(np.mod((k + delta) * 2.0 * np.pi / ORI_BINS, 2.0 * np.pi))
    return angles


# DESCRIPTOR
DESC_POINTS = 17


def descriptor(octave, keypoint, angle):
    spacing = 0.75 * scale_sigma(keypoint["scale"])
    axis_u = spacing * np.array([np.cos(angle), np.sin(angle)])
    axis_v = np.array([-axis_u[1], axis_u[0]])
    steps = np.arange(DESC_POINTS) - 8.0
    px = keypoint["xo"] + steps[:, None] * axis_u[0] + steps[None, :] * axis_v[0]
    py = keypoint["yo"] + steps[:, None] * axis_u[1] + steps[None, :] * axis_v[1]
    du, dv = cell_gradients(sample(octave.gauss[keypoint["level"]], px, py))

    u = np.arange(DESC_POINTS - 1) - 7.5
    weight = np.exp(-(u[:, None] ** 2 + u[None, :] ** 2) / 128.0)
    magnitude = np.hypot(du, dv) * weight
    phi = np.mod(np.arctan2(dv, du), 2.0 * np.pi) * 8.0 / (2.0 * np.pi)
    angle_bin = np.floor(phi)
    angle_fraction = phi - angle_bin
    angle_bin = angle_bin.astype(int) % 8

    histogram = np.zeros((4, 4, 8))  # row, column, angle
    cells = np.arange(DESC_POINTS - 1)
    spatial = (2.0 * cells - 3.0) / 8.0
    first = np.floor(spatial).astype(int)
    fraction = spatial - first
    for i in cells:
        for j in cells:
            for column, column_weight in ((first[i], 1.0 - fraction[i]), (first[i] + 1, fraction[i])):
                for row, row_weight in ((first[j], 1.0 - fraction[j]), (first[j] + 1, fraction[j])):
                    if 0 <= row < 4 and 0 <= column < 4 and row_weight * column_weight > 0.0:
                        vote = magnitude[i, j] * row_weight * column_weight
                        histogram[row, column, angle_bin[i, j]] += vote * (1.0 - angle_fraction[i, j])
                        histogram[row, column, (angle_bin[i, j] + 1) % 8] += vote * angle_fraction[i, j]

    vector = histogram.ravel()
    norm = np.linalg.norm(vector)
    if norm == 0.0:
        return np.zeros(128), np.zeros(128, dtype=np.int64)
    clamped = np.minimum(vector / norm, 0.2)
    values = np.minimum(255.0, 512.0 * clamped / np.linalg.norm(clamped))
    return values, np.floor(values + 0.5).astype(np.int64)


# FRAME
def run_octave(octave, settings, counters):
    candidates = find_candidates(octave, settings.contrast)
    counters["candidates"] += len(candidates)
    accepted = []
    for candidate in candidates:
        reason, keypoint = refine(octave, candidate, settings.contrast, settings.edge_ratio)
        if reason:
            counters["rejected_" + reason] += 1
        else:
            accepted.append(keypoint)
    counters["accepted"] += len(accepted)
    kept = select(accepted, settings.budget)
    counters["dropped_selection"] += len(accepted) - len(kept)

    records = []
    for keypoint in kept:
        angles = orientation_peaks(orientation_histogram(octave, keypoint))
        if not angles:
            counters["dropped_no_peak"] += 1
            continue
        counters["oriented"] += 1
        for peak, angle in enumerate(angles):
            values, bytes_ = descriptor(octave, keypoint, angle)
            record = dict(keypoint)
            record.update(peak=peak, angle=angle, descriptor=values, descriptor_bytes=bytes_,
                          x=keypoint["xo"] * 2**octave.index, y=keypoint["yo"] * 2**octave.index)
            records.append(record)
    return records


def run_frame(pixels, maxval, settings):
    counters = {name: 0 for name in (
        "candidates", "accepted", "rejected_contrast", "rejected_edge", "rejected_singular",
        "rejected_unstable", "dropped_selection", "dropped_no_peak", "oriented")}
    records = []
    for octave in build_octaves(pixels, maxval, settings):
        records += run_octave(octave, settings, counters)
    return records, counters


def format_record(record, floats=False):
    header = (f"{record['octave']} {record['level']} {record['peak']} "
              f"{int(record['minimum'])} {int(record['relocated'])} "
              f"{record['x']:.6f} {record['y']:.6f} {record['scale']:.6f} "
              f"{np.degrees(record['angle']):.6f} {record['response']:.6f}")
    if floats:
        return header + " " + " ".join(f"{value:.4f}" for value in record["descriptor"])
    return header + " " + " ".join(str(int(value)) for value in record["descriptor_bytes"])


def main():
    parser = argparse.ArgumentParser(description="Double-precision SIFT model.")
    parser.add_argument("scene")
    parser.add_argument("settings")
    parser.add_argument("--candidates", action="store_true", help="list detector candidates only")
    parser.add_argument("--floats", action="store_true", help="print descriptors unrounded")
    args = parser.parse_args()

    pixels, maxval = read_pgm(args.scene)
    settings = Settings.load(args.settings)
    if args.candidates:
        records = []
        for octave in build_octaves(pixels, maxval, settings):
            records += candidate_records(octave, settings.contrast)
        for record in candidate_order(records):
            print(f"{record['octave']} {record['level']} {record['x']} {record['y']} "
                  f"{record['response']:.3f}")
        return 0

    records, counters = run_frame(pixels, maxval, settings)
    for record in records:
        print(format_record(record, args.floats))
    print(" ".join(f"{name}={value}" for name, value in counters.items()), file=sys.stderr)
    return 0


if __name__ == "__main__":
    sys.exit(main())
