#!/usr/bin/env python3

import argparse
import ctypes
import math
import pathlib
import sys
import tempfile

import numpy as np
from scipy import ndimage

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "py"))
import settings  # noqa: E402

IN_ADDR = 0x1000
RING_ADDR = 0x1000000
RING_SIZE = 4096
BASE_ADDR = 0x2000000
STAGE_ADDR = 0x3000000
STAGE_SIZE = 16384
RECORD_WORDS = 36

failures = []


def check(condition, message):
    if not condition:
        failures.append(message)
        print("FAIL", message)


# SETUP
def register_writes(width, height, octaves, stripe, contrast, edge=0xA0, budget=0, fmt10=0):
    pitch = (width * (2 if fmt10 else 1) + 15) // 16 * 16
    writes = {0x040: IN_ADDR, 0x044: 0, 0x048: pitch, 0x04C: width | height << 16, 0x050: fmt10,
              0x054: octaves, 0x058: stripe, 0x05C: contrast, 0x060: edge, 0x064: budget,
              0x068: RING_ADDR, 0x06C: 0, 0x070: RING_SIZE, 0x074: STAGE_ADDR, 0x078: 0,
              0x07C: STAGE_SIZE}
    for octave in range(1, 4):
        offset = 0x080 + 16 * (octave - 1)
        writes[offset] = BASE_ADDR * octave
        writes[offset + 4] = 0
        writes[offset + 8] = (2 * (width >> octave) + 15) // 16 * 16
    for bank in range(2):
        for scale in range(6):
            coefs = settings.quantize_kernel(settings.added_sigma(bank, scale))
            for tap in range(16):
                writes[settings.coef_offset(bank, scale, tap)] = int(coefs[tap])
    return writes


def scene(width, height, seed, fmt10=0, blur=2.0):
    rng = np.random.default_rng(seed)
    image = ndimage.gaussian_filter(rng.standard_normal((height, width)), blur)
    top = 1023 if fmt10 else 255
    image = (image - image.min()) / (image.max() - image.min()) * top
    return np.floor(image + 0.5).astype(np.int64)


class Model:
    def __init__(self, path):
        self.lib = ctypes.CDLL(str(path))
        self.lib.skr_mem_load_pgm.argtypes = [ctypes.c_char_p, ctypes.c_int64, ctypes.c_int, ctypes.c_int]
        self.folder = tempfile.TemporaryDirectory()

    def run(self, image, writes, fmt10=0, desc_en=1, budget_en=1, candidates=0, reset=True):
        height, width = image.shape
        path = pathlib.Path(self.folder.name) / "scene.pgm"
        top = 1023 if fmt10 else 255
        with open(path, "wb") as out:
            out.write(f"P5\n{width} {height}\n{top}\n".encode())
            out.write(image.astype(">u2" if fmt10 else np.uint8).tobytes())
        if reset:
            self.lib.skr_model_reset()
        self.lib.skr_mem_clear()
        pitch = (width * (2 if fmt10 else 1) + 15) // 16 * 16
        loaded = self.lib.skr_mem_load_pgm(str(path).encode(), IN_ADDR, pitch, fmt10)
        check(loaded == (width | height << 16), "scene load")
        for offset, value in writes.items():
            self.lib.skr_model_reg_write(offset, ctypes.c_int32(value & 0xFFFFFFFF).value)
        self.lib.skr_model_set_candidate_records(candidates)
        return self.lib.skr_model_run(desc_en, budget_en)

    def records(self, words=RECORD_WORDS):
        count = self.lib.skr_model_record_count()
        data = np.zeros((count, words), dtype=np.int64)
        for index in range(count):
            for word in range(words):
                data[index, word] = self.lib.skr_model_record_word(index, word) & 0xFFFFFFFF
        return data

    def counter(self, offset):
        return self.lib.skr_model_counter(offset) & 0xFFFFFFFF


# INDEPENDENT FRONT
def gauss(base, coefs):
    height, width = base.shape
    padded = np.pad(base, 15, mode="edge")
    vertical = coefs[0] * padded[15:15 + height, :]
    for k in range(1, 16):
        vertical = vertical + coefs[k] * (padded[15 - k:15 - k + height, :] + padded[15 + k:15 + k + height, :])
    vertical = (vertical + 32768) >> 16
    out = coefs[0] * vertical[:, 15:15 + width]
    for k in range(1, 16):
        out = out + coefs[k] * (vertical[:, 15 - k:15 - k + width] + vertical[:, 15 + k:15 + k + width])
    return (out + 32768) >> 16


def scale_space(image, writes, octaves, fmt10):
    base = (image & 0x3FF) << 6 if fmt10 else image << 8
    pyramid = []
    for octave in range(octaves):
        bank = 0 if octave == 0 else 1
        coefs = lambda scale: np.array([writes[settings.coef_offset(bank, scale, t)] for t in range(16)],
                                       dtype=np.int64)
        images = [gauss(base, coefs(scale)) for scale in range(6)]
        pyramid.append(images)
        base = images[3][::2, ::2]
    return pyramid


def candidates(images, contrast, stripe):
    height, width = images[0].shape
    dog = [images[k + 1] - images[k] for k in range(5)]
    found = []
    for k in range(1, 4):
        centre = dog[k][5:height - 5, 5:width - 5]
        is_max = np.ones(centre.shape, bool)
        is_min = np.ones(centre.shape, bool)
        for dk in (-1, 0, 1):
            for dy in (-1, 0, 1):
                for dx in (-1, 0, 1):
                    if dk == dy == dx == 0:
                        continue
                    other = dog[k + dk][5 + dy:height - 5 + dy, 5 + dx:width - 5 + dx]
                    is_max &= centre > other
                    is_min &= centre < other
        hits = (is_max | is_min) & (2 * np.abs(centre) > contrast)
        for y, x in zip(*np.nonzero(hits)):
            found.append((y + 5, x + 5, k, (x + 5) // stripe, int(centre[y, x])))
    return sorted(found)


def check_front(model, width, height, octaves, stripe, fmt10, seed):
    name = f"front {width}x{height} octaves {octaves} stripe {stripe} fmt10 {fmt10}"
    image = scene(width, height, seed, fmt10, blur=1.0)
    writes = register_writes(width, height, octaves, stripe, contrast=200, fmt10=fmt10)
    check(model.run(image, writes, fmt10, candidates=1) == 0, name + ": run")
    pyramid = scale_space(image, writes, octaves, fmt10)
    rng = np.random.default_rng(seed)
    expected = []
    for octave, images in enumerate(pyramid):
        rows, cols = images[0].shape
        for scale in range(6):
            for _ in range(300):
                x, y = int(rng.integers(cols)), int(rng.integers(rows))
                if model.lib.skr_model_gauss(octave, scale, x, y) != images[scale][y, x]:
                    check(False, f"{name}: G{scale} of octave {octave} at ({x}, {y})")
                    break
        if octave:
            previous = pyramid[octave - 1][3]
            for _ in range(300):
                x, y = int(rng.integers(cols)), int(rng.integers(rows))
                if model.lib.skr_model_base(octave, x, y) != previous[2 * y, 2 * x]:
                    check(False, f"{name}: base of octave {octave} at ({x}, {y})")
                    break
        for y, x, k, stripe_index, d in candidates(images, 200, stripe):
            fx = (x << octave) << 12
            fy = (y << octave) << 12
            response = (d * 64) & 0xFFFFFF
            flags = 1 | (2 if d < 0 else 0)
            words = [fx | (fy & 0xFF) << 24, fy >> 8, (response & 0xFFFF) << 16,
                     response >> 16 | (octave | k << 2) << 8 | flags << 24] + [0] * 32
            expected.append((words, stripe_index, octave))
    got = model.records()
    check(len(got) == len(expected), f"{name}: {len(got)} records, {len(expected)} expected")
    for index, (words, stripe_index, octave) in enumerate(expected[:len(got)]):
        if list(got[index]) != words or model.lib.skr_model_record_stripe(index) != stripe_index \
                or model.lib.skr_model_record_octave(index) != octave:
            check(False, f"{name}: record {index}")
            break
    for offset in (0x100, 0x130, 0x134):
        check(model.counter(offset) == len(expected), f"{name}: counter {offset:#x}")
    check(model.counter(0x104) == 0 and model.counter(0x12C) == 0, f"{name}: keypoint counters")
    pairs = sum((((height >> o) + 30) * (min(stripe, (width >> o) - x0) + 112) // 2)
                for o in range(octaves) for x0 in range(0, width >> o, stripe))
    check(model.counter(0x13C) == pairs, f"{name}: CNT_FRONT_PAIRS")
    print(name + ":", len(expected), "candidate records")


# CONFIGURATION CHECKS
def check_config(model):
    image = scene(128, 64, 1)
    base = register_writes(128, 64, 2, 64, contrast=200)
    cases = [({}, 0), ({0x04C: 120 | 64 << 16}, 1), ({0x04C: 48 | 64 << 16}, 1),
             ({0x04C: 3856 | 64 << 16}, 1), ({0x04C: 128 | 60 << 16}, 2), ({0x04C: 128 | 2168 << 16}, 2),
             ({0x050: 2}, 3), ({0x054: 0}, 4), ({0x054: 5}, 4), ({0x058: 96}, 5), ({0x058: 576}, 5),
             ({0x040: IN_ADDR + 8}, 6), ({0x048: 112}, 6), ({0x050: 1, 0x048: 128}, 6),
             ({0x080: BASE_ADDR + 8}, 7), ({0x088: 112}, 7), ({0x054: 1, 0x088: 112}, 0),
             ({0x068: RING_ADDR + 8}, 8), ({0x070: 1}, 9), ({0x400: 0}, 11), ({0x600: 0}, 12),
             ({0x600: 0, 0x054: 1}, 0), ({0x04C: 120, 0x054: 0}, 1)]
    ring_end = RING_ADDR + RING_SIZE * 144
    stage_bytes = STAGE_SIZE * 144
    base_end = BASE_ADDR + 31 * 128 + 128
    in_end = IN_ADDR + 63 * 128 + 128
    in8_end = IN_ADDR + 63 * 256 + 128
    in10_end = IN_ADDR + 63 * 256 + 256
    cases += [({0x074: STAGE_ADDR + 8}, 13), ({0x07C: 0}, 13), ({0x074: RING_ADDR + 8}, 13),
              ({0x074: ring_end - 16}, 14), ({0x074: RING_ADDR - 16}, 14), ({0x074: ring_end}, 0),
              ({0x074: RING_ADDR - stage_bytes}, 0), ({0x074: RING_ADDR - stage_bytes, 0x07C: 0xFFFF}, 0),
              ({0x074: RING_ADDR - stage_bytes + 16}, 14), ({0x074: RING_ADDR - 16, 0x078: 1, 0x06C: 1}, 14),
              ({0x074: RING_ADDR - 16, 0x078: 1}, 0),
              ({0x074: BASE_ADDR + 16}, 15), ({0x074: BASE_ADDR + 16, 0x054: 1}, 0),
              ({0x074: base_end - 16}, 15), ({0x074: base_end}, 0), ({0x074: BASE_ADDR - stage_bytes}, 0),
              ({0x074: BASE_ADDR * 3 - 16, 0x054: 4}, 15), ({0x074: BASE_ADDR * 3 - 16, 0x054: 3}, 0),
              ({0x074: IN_ADDR}, 16), ({0x074: in_end - 16}, 16), ({0x074: in_end}, 0),
              ({0x048: 256, 0x074: in8_end}, 0), ({0x048: 256, 0x050: 1, 0x074: in8_end}, 16),
              ({0x048: 256, 0x050: 1, 0x074: in10_end}, 0), ({0x074: IN_ADDR, 0x070: 1}, 9)]
    for change, code in cases:
        writes = dict(base)
        writes.update(change)
        got = model.run(image, writes)
        check(got == code, f"configuration {change}: code {got}, expected {code}")

    # The ranges take the record size of the build.
    writes = dict(base)
    writes[0x074] = RING_ADDR + RING_SIZE * 16
    check(model.run(image, writes, desc_en=0) == 0, "configuration: staging after a ring of 16-byte records")
    check(model.run(image, writes) == 14, "configuration: the same staging in a ring of 144-byte records")
    writes[0x07C] = 100
    writes[0x074] = RING_ADDR - 16 * 100 + 16
    check(model.run(image, writes, desc_en=0) == 14, "configuration: 16-byte staging reaching the ring")
    check(model.run(image, base) == 0, "configuration: good frame")
    count = model.lib.skr_model_record_count()
    pairs = model.counter(0x13C)
    writes = dict(base)
    writes[0x054] = 0
    check(model.run(image, writes, reset=False) == 4, "configuration: refused start")
    check(model.lib.skr_model_record_count() == count and model.counter(0x13C) == pairs,
          "configuration: a refused start keeps the last results")
    print("configuration", len(cases), "cases")


# FRAME-END COPIES AND THE REGISTER MAP
def copies(model):
    return [model.lib.skr_model_last_counter(0x180 + 4 * index) & 0xFFFFFFFF for index in range(21)]


def counters(model):
    return [model.counter(0x100 + 4 * index) for index in range(21)]


def check_copies(model):
    lib = model.lib
    lib.skr_model_reset()
    check(copies(model) == [0] * 21, "copies: 0 after reset")
    check(lib.skr_model_build(1, 1) == 0x1203 and lib.skr_model_build(0, 0) == 0x1200,
          "copies: BUILD version 1.2")
    mapped = [0x000, 0x018, 0x020, 0x028, 0x040, 0x07C, 0x080, 0x0A8, 0x100, 0x150, 0x180, 0x1D0,
              0x400, 0x57C, 0x600, 0x77C, 0x1D3]
    unmapped = [0x01C, 0x02C, 0x03C, 0x08C, 0x0AC, 0x0B0, 0x0FC, 0x154, 0x17C, 0x1D4, 0x1FC, 0x200,
                0x3FC, 0x580, 0x5FC, 0x780, 0x800, 0xFFC]
    check(all(lib.skr_model_mapped(offset) for offset in mapped), "copies: mapped offsets")
    check(not any(lib.skr_model_mapped(offset) for offset in unmapped), "copies: unmapped offsets")

    image = scene(128, 64, 3)
    writes = register_writes(128, 64, 1, 64, contrast=100)
    check(model.run(image, writes) == 0, "copies: run")
    first = counters(model)
    check(first[12] > 6 and copies(model) == first, "copies: equal to the counters of the frame")
    for offset in range(0x180, 0x1D4, 4):
        lib.skr_model_reg_write(offset, -1)
    refused = dict(writes)
    refused[0x04C] = 72 | 64 << 16
    check(model.run(image, refused, reset=False) == 1 and copies(model) == first
          and counters(model) == first, "copies: kept by writes and a refused start")

    # A ring of 6 that the host never reads keeps 5 records.
    writes[0x070] = 6
    lib.skr_model_reset()
    lib.skr_model_set_idle_host(1)
    check(model.run(image, writes, reset=False) == 0, "copies: run into a ring of 6")
    jobs = first[12]
    got = counters(model)
    check(got[13] == 5 and got[9] == jobs - 5 and copies(model) == got, "copies: ring-full drops")
    writes[0x064] = 2
    check(model.run(image, writes, reset=False) == 0, "copies: second frame into the full ring")
    second = counters(model)
    check(second[12] < jobs and second[13] == 0 and second[9] == second[12] and copies(model) == second,
          "copies: second frame dropped whole")
    lib.skr_model_set_idle_host(0)
    print(f"copies: {jobs} records with 5 kept in a ring of 6, then {second[12]} dropped")


# STRIPE WIDTHS AND COUNTERS
def check_stripes(model):
    image = scene(512, 128, 5)
    sets = {}
    for stripe in (64, 128, 192, 256, 512):
        writes = register_writes(512, 128, 3, stripe, contrast=100)
        check(model.run(image, writes) == 0, f"stripe {stripe}: run")
        records = model.records()
        sets[stripe] = sorted(tuple(r) for r in records)
        c = {offset: model.counter(offset) for offset in range(0x100, 0x154, 4)}
        check(c[0x100] == c[0x104] + c[0x108] + c[0x10C] + c[0x110] + c[0x114],
              f"stripe {stripe}: candidate identity")
        check(c[0x104] == c[0x12C] + c[0x118] + c[0x11C] + c[0x120] + c[0x14C],
              f"stripe {stripe}: accepted identity")
        check(c[0x130] == c[0x134] == len(records) and c[0x124] == 0 and c[0x128] == 0 and c[0x148] == 0
              and c[0x14C] == 0, f"stripe {stripe}: record counters")
        octaves = [model.lib.skr_model_record_octave(i) for i in range(len(records))]
        check(octaves == sorted(octaves), f"stripe {stripe}: octave order")
        sets[stripe] = [tuple(r) for r in records]
        if stripe < 512:
            stripes = {model.lib.skr_model_record_stripe(i) for i in range(len(records))}
            check(len(stripes) > 1, f"stripe {stripe}: records from several stripes")
    for stripe in sets:
        check(sets[stripe] == sets[64], f"stripe {stripe}: records or their order differ from stripe 64")
    print("stripe widths", sorted(sets), len(sets[64]), "records each, in one order")


def check_staging(model, stripe):
    name = f"staging stripe {stripe}"
    image = scene(512, 128, 5)
    writes = register_writes(512, 128, 2, stripe, contrast=100)
    check(model.run(image, writes) == 0, name + ": run")
    full = model.records()
    jobs = [model.lib.skr_model_pass_records(o) for o in range(2)]
    check(jobs[0] > jobs[1] > 0 and sum(jobs) == len(full), f"{name}: pass records {jobs}")
    check(model.lib.skr_model_stage_full() == 0, f"{name}: no overflow with a large buffer")
    check(model.lib.skr_model_pass_counter(0, 0x130) == jobs[0]
          and model.lib.skr_model_pass_counter(1, 0x130) == sum(jobs)
          and model.lib.skr_model_pass_counter(1, 0x100) == model.counter(0x100), f"{name}: pass counters")

    # The pass that reaches the capacity exactly still merges.
    writes[0x07C] = jobs[0]
    model.run(image, writes)
    check(np.array_equal(model.records(), full) and model.counter(0x148) == 0
          and model.lib.skr_model_stage_full() == 0, f"{name}: capacity equal to pass 0")

    # One record over the capacity drops the whole of pass 0.
    writes[0x07C] = jobs[0] - 1
    model.run(image, writes)
    got = model.records()
    check(np.array_equal(got, full[jobs[0]:]), f"{name}: pass 1 alone after the overflow of pass 0")
    check(model.counter(0x148) == jobs[0] and model.counter(0x130) == sum(jobs)
          and model.counter(0x134) == jobs[1] and model.lib.skr_model_stage_full() == 1,
          f"{name}: staging drop counters")
    stage = [model.lib.skr_model_record_stage_index(i) for i in range(len(got))]
    check(sorted(stage) == list(range(jobs[1])), f"{name}: pass 1 stages from record 0")

    writes[0x07C] = jobs[1] - 1
    model.run(image, writes)
    check(model.lib.skr_model_record_count() == 0 and model.counter(0x148) == sum(jobs),
          f"{name}: both passes over the capacity")
    print(f"{name}: passes of {jobs[0]} and {jobs[1]} records, overflow at {jobs[0] - 1} and {jobs[1] - 1}")


def check_builds(model):
    image = scene(256, 128, 9)
    writes = register_writes(256, 128, 2, 128, contrast=40, edge=0xFF)
    model.run(image, writes)
    full = model.records()
    model.run(image, writes, desc_en=0)
    short = model.records(4)
    check(len(full) == len(short), "build without descriptor: record count")
    check(np.array_equal(full[:, :3], short[:, :3]), "build without descriptor: header words")
    check(np.array_equal(full[:, 3] | 0x08000000, short[:, 3]), "build without descriptor: NO_DESC")
    writes[0x064] = 3
    model.run(image, writes, budget_en=0)
    check(np.array_equal(model.records(), full), "build without selector ignores BUDGET")
    model.run(image, writes)
    accepted = model.counter(0x104)
    dropped = model.counter(0x11C)
    kept = accepted - dropped
    check(dropped > 0 and model.counter(0x118) == 0, "budget drops without the tile cap")
    check(kept <= 3 * (4 * 4 + 2 * 2), "budget keeps at most N per tile")

    dense = scene(256, 128, 9, blur=2.0)
    writes = register_writes(256, 128, 2, 64, contrast=2, edge=0xFF)
    model.run(dense, writes)
    capped = model.counter(0x118)
    tiles = 4 * 4 + 2 * 2
    check(capped > 0, "tile cap drops on a dense scene")
    check(model.counter(0x104) - capped <= 16 * tiles, "tile cap keeps at most 16 per tile")
    print("builds", len(full), "records,", dropped, "budget drops,", capped, "tile cap drops")


# KEYPOINT PATH AGAINST DOUBLE PRECISION
def bilinear(image, x, y):
    rows, cols = image.shape
    x0 = math.floor(x)
    y0 = math.floor(y)
    fx = x - x0
    fy = y - y0
    at = lambda xx, yy: image[min(max(yy, 0), rows - 1), min(max(xx, 0), cols - 1)]
    top = at(x0, y0) * (1 - fx) + at(x0 + 1, y0) * fx
    bottom = at(x0, y0 + 1) * (1 - fx) + at(x0 + 1, y0 + 1) * fx
    return top * (1 - fy) + bottom * fy


def cell_gradients(samples, cells):
    du = samples[:cells, 1:cells + 1] + samples[1:cells + 1, 1:cells + 1] - samples[:cells, :cells] \
        - samples[1:cells + 1, :cells]
    dv = samples[1:cells + 1, :cells] + samples[1:cells + 1, 1:cells + 1] - samples[:cells, :cells] \
        - samples[:cells, 1:cells + 1]
    return np.hypot(du, dv), np.arctan2(dv, du) % (2 * math.pi)


def orientation(image, x, y, sigma):
    step = 0.9 * sigma
    samples = np.array([[bilinear(image, x + (i - 5) * step, y + (j - 5) * step) for i in range(11)]
                        for j in range(11)])
    magnitude, angle = cell_gradients(samples, 10)
    u = np.arange(10) - 4.5
    radius2 = u[None, :] ** 2 + u[:, None] ** 2
    weight = np.where(radius2 <= 25, np.exp(-0.18 * radius2), 0.0)
    position = angle / (2 * math.pi) * 36
    lower = np.floor(position).astype(int) % 36
    upper_share = position - np.floor(position)
    hist = np.zeros(36)
    np.add.at(hist, lower, magnitude * weight * (1 - upper_share))
    np.add.at(hist, (lower + 1) % 36, magnitude * weight * upper_share)
    smooth = np.roll(hist, 1) + 2 * hist + np.roll(hist, -1)
    peaks = []
    for k in range(36):
        left, centre, right = smooth[k - 1], smooth[k], smooth[(k + 1) % 36]
        if centre > left and centre >= right and centre >= 0.8 * smooth.max():
            peaks.append(((k + (right - left) / (2 * (2 * centre - left - right))) * 10) % 360)
    return peaks


def descriptor(image, x, y, sigma, angle):
    step = 0.75 * sigma
    c, s = math.cos(angle), math.sin(angle)
    samples = np.array([[bilinear(image, x + ((i - 8) * c - (j - 8) * s) * step,
                                  y + ((i - 8) * s + (j - 8) * c) * step) for i in range(17)]
                        for j in range(17)])
    magnitude, phi = cell_gradients(samples, 16)
    hist = np.zeros(128)
    for b in range(16):
        for a in range(16):
            vote = magnitude[b, a] * math.exp(-((a - 7.5) ** 2 + (b - 7.5) ** 2) / 128)
            position = phi[b, a] / (2 * math.pi) * 8
            bin0 = int(position) % 8
            share = position - int(position)
            col = (a - 1.5) / 4
            row = (b - 1.5) / 4
            col0 = math.floor(col)
            row0 = math.floor(row)
            for rr, wr in ((row0, 1 - (row - row0)), (row0 + 1, row - row0)):
                for cc, wc in ((col0, 1 - (col - col0)), (col0 + 1, col - col0)):
                    if 0 <= rr < 4 and 0 <= cc < 4:
                        element = (4 * rr + cc) * 8
                        hist[element + bin0] += vote * wr * wc * (1 - share)
                        hist[element + (bin0 + 1) % 8] += vote * wr * wc * share
    vector = hist / max(np.linalg.norm(hist), 1e-30)
    vector = np.minimum(vector, 0.2)
    vector = vector / max(np.linalg.norm(vector), 1e-30)
    return np.minimum(255, np.floor(512 * vector + 0.5))


def double_fit(dog, x, y, k):
    d0 = dog(k, x, y)
    gradient = np.array([dog(k, x + 1, y) - dog(k, x - 1, y), dog(k, x, y + 1) - dog(k, x, y - 1),
                         dog(k + 1, x, y) - dog(k - 1, x, y)]) / 2
    hessian = np.zeros((3, 3))
    hessian[0, 0] = dog(k, x + 1, y) + dog(k, x - 1, y) - 2 * d0
    hessian[1, 1] = dog(k, x, y + 1) + dog(k, x, y - 1) - 2 * d0
    hessian[2, 2] = dog(k + 1, x, y) + dog(k - 1, x, y) - 2 * d0
    hessian[0, 1] = hessian[1, 0] = (dog(k, x + 1, y + 1) - dog(k, x + 1, y - 1)
                                     - dog(k, x - 1, y + 1) + dog(k, x - 1, y - 1)) / 4
    hessian[0, 2] = hessian[2, 0] = (dog(k + 1, x + 1, y) - dog(k - 1, x + 1, y)
                                     - dog(k + 1, x - 1, y) + dog(k - 1, x - 1, y)) / 4
    hessian[1, 2] = hessian[2, 1] = (dog(k + 1, x, y + 1) - dog(k - 1, x, y + 1)
                                     - dog(k + 1, x, y - 1) + dog(k - 1, x, y - 1)) / 4
    if abs(np.linalg.det(hessian)) <= 2.0 ** -20 * np.abs(hessian).max() ** 3:
        return None
    return hessian, gradient, d0, -np.linalg.solve(hessian, gradient)


def double_refine(dog, x, y, k, contrast, edge):
    fit = double_fit(dog, x, y, k)
    if fit is None:
        return 0x110
    steps = [1 if v > 0.5 else -1 if v < -0.5 else 0 for v in fit[3]]
    if any(steps):
        x, y, k = x + steps[0], y + steps[1], k + steps[2]
        if not 1 <= k <= 3:
            return 0x114
        fit = double_fit(dog, x, y, k)
        if fit is None:
            return 0x110
        if np.abs(fit[3]).max() > 0.5:
            return 0x114
    hessian, gradient, d0, offset = fit
    if abs(d0 + gradient @ offset / 2) < contrast:
        return 0x108
    ratio = edge / 16
    trace = hessian[0, 0] + hessian[1, 1]
    det = hessian[0, 0] * hessian[1, 1] - hessian[0, 1] ** 2
    if not (det > 0 and ratio * trace * trace < (ratio + 1) ** 2 * det):
        return 0x10C
    return 0x104


def check_refiner(model, seed, blur, contrast, edge):
    name = f"refiner seed {seed} contrast {contrast} edge {edge:#x}"
    image = scene(384, 192, seed, blur=blur)
    writes = register_writes(384, 192, 2, 128, contrast=contrast, edge=edge)
    model.run(image, writes, candidates=1)
    found = model.records(4)
    octaves = [model.lib.skr_model_record_octave(i) for i in range(len(found))]
    model.run(image, writes)
    pyramid = scale_space(image, writes, 2, 0)
    expected = dict.fromkeys((0x104, 0x108, 0x10C, 0x110, 0x114), 0)
    for words, octave in zip(found, octaves):
        x = int(words[0] & 0xFFFFFF) >> 12 >> octave
        y = int(words[0] >> 24 | (words[1] & 0xFFFF) << 8) >> 12 >> octave
        images = pyramid[octave]
        dog = lambda k, xx, yy: float(images[k + 1][yy, xx] - images[k][yy, xx])
        expected[double_refine(dog, x, y, int(words[3] >> 10 & 3), contrast, edge)] += 1
    got = {offset: model.counter(offset) for offset in expected}
    differ = sum(abs(got[offset] - expected[offset]) for offset in expected)
    check(differ <= len(found) // 100, f"{name}: outcomes {got}, double precision {expected}")
    names = {0x104: "accepted", 0x108: "contrast", 0x10C: "edge", 0x110: "singular", 0x114: "unstable"}
    print(f"{name}: {len(found)} candidates,", ", ".join(f"{names[o]} {got[o]}" for o in names))


# ARITHMETIC OF THE SPECIFICATION, WRITTEN AGAIN
def round_half_up(value):
    return int(math.floor(value + 0.5))


RECIP_SEED = [round_half_up(65536 / (1 + (i + 0.5) / 64)) for i in range(64)]
RSQRT_SEED = [round_half_up(65536 / math.sqrt((i + 16.5) / 16)) for i in range(48)]
ATAN = [round_half_up(math.atan(2.0 ** -i) * 2 ** 20 / (2 * math.pi)) for i in range(14)]


def floor_scale(value, exponent):
    return value << exponent if exponent >= 0 else value >> -exponent


def spec_recip(a):
    if a == 0:
        return (1 << 25) - 1, 0
    p = a.bit_length() - 1
    m = floor_scale(a, 23 - p)
    y = RECIP_SEED[(m >> 17) & 63] << 8
    for _ in range(2):
        y = (y * ((1 << 25) - ((m * y) >> 23))) >> 24
    return y, p


def spec_rsqrt(a):
    if a == 0:
        return 0, 0
    q = (a.bit_length() - 1) >> 1
    m = floor_scale(a, 22 - 2 * q)
    y = RSQRT_SEED[(m >> 18) - 16] << 8
    for _ in range(2):
        y = (y * (3 * (1 << 24) - ((m * ((y * y) >> 24)) >> 22))) >> 25
    return y, q


def spec_vector(du, dv):
    x, y, z = (-8 * du, -8 * dv, 1 << 19) if du < 0 else (8 * du, 8 * dv, 0)
    for i in range(14):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
    return x >> 3, ((z + 8) >> 4) & 0xFFFF


def spec_rotate(angle):
    flip = ((angle + (1 << 14)) & 0xFFFF) >= 1 << 15
    t = (angle + (1 << 15)) & 0xFFFF if flip else angle
    z = 16 * (t - 65536 if t >= 32768 else t)
    x, y = 39797, 0
    for i in range(14):
        if z >= 0:
            x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
        else:
            x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
    return (-x, -y) if flip else (x, y)


def spec_fit(box, mx, my, mk):
    def d(dx, dy, dk):
        return box[2 + mk + dk][2 + my + dy][2 + mx + dx]
    r = [2 * (d(1, 0, 0) - d(-1, 0, 0)), 2 * (d(0, 1, 0) - d(0, -1, 0)), 2 * (d(0, 0, 1) - d(0, 0, -1))]
    k = [[0] * 3 for _ in range(3)]
    k[0][0] = 4 * (d(1, 0, 0) + d(-1, 0, 0) - 2 * d(0, 0, 0))
    k[1][1] = 4 * (d(0, 1, 0) + d(0, -1, 0) - 2 * d(0, 0, 0))
    k[2][2] = 4 * (d(0, 0, 1) + d(0, 0, -1) - 2 * d(0, 0, 0))
    k[0][1] = k[1][0] = d(1, 1, 0) - d(1, -1, 0) - d(-1, 1, 0) + d(-1, -1, 0)
    k[0][2] = k[2][0] = d(1, 0, 1) - d(1, 0, -1) - d(-1, 0, 1) + d(-1, 0, -1)
    k[1][2] = k[2][1] = d(0, 1, 1) - d(0, 1, -1) - d(0, -1, 1) + d(0, -1, -1)
    e = max(0, max([abs(v) for row in k for v in row] + [abs(v) for v in r]).bit_length() - 15)
    kn = [[v >> e for v in row] for row in k]
    rn = [v >> e for v in r]
    (xx, xy, xs), (_, yy, ys), (_, _, ss) = kn
    adj = [[yy * ss - ys * ys, xs * ys - xy * ss, xy * ys - xs * yy],
           [xs * ys - xy * ss, xx * ss - xs * xs, xy * xs - xx * ys],
           [xy * ys - xs * yy, xy * xs - xx * ys, xx * yy - xy * xy]]
    det = xx * adj[0][0] + xy * adj[0][1] + xs * adj[0][2]
    if abs(det) <= max(abs(v) for row in kn for v in row) ** 3 >> 20:
        return None
    y, p = spec_recip(abs(det))
    offset = []
    for i in range(3):
        n = -(adj[i][0] * rn[0] + adj[i][1] * rn[1] + adj[i][2] * rn[2])
        if abs(n) >= 1 << (p + 2):
            offset.append(1 << 21 if (n < 0) == (det < 0) else -(1 << 21))
        else:
            v = floor_scale(n, 20 - p)
            v = -v if det < 0 else v
            offset.append(max(-(1 << 21), min(1 << 21, (v * y) >> 24)))
    return kn, r, offset


def spec_refine(box, x, y, level, octave, contrast, edge):
    steps = [0, 0, 0]
    fit = spec_fit(box, 0, 0, 0)
    if fit is None:
        return 3, None
    moved = [1 if v > 1 << 19 else -1 if v < -(1 << 19) else 0 for v in fit[2]]
    if any(moved):
        steps = moved
        if not 1 <= level + steps[2] <= 3:
            return 4, None
        fit = spec_fit(box, *steps)
        if fit is None:
            return 3, None
        if any(abs(v) > 1 << 19 for v in fit[2]):
            return 4, None
    kn, r, offset = fit
    total = sum(r[i] * offset[i] for i in range(3))
    response = 64 * box[2 + steps[2]][2 + steps[1]][2 + steps[0]] + ((total + (1 << 16)) >> 17)
    fields = [((((x + steps[0]) << 20) + offset[0]) * (1 << octave) + 128) >> 8,
              ((((y + steps[1]) << 20) + offset[1]) * (1 << octave) + 128) >> 8,
              (((level + steps[2]) << 20) + offset[2] + 64) >> 7,
              response, level + steps[2], int(any(steps))] + offset
    if abs(response) < 64 * contrast:
        return 1, fields
    trace = kn[0][0] + kn[1][1]
    det = kn[0][0] * kn[1][1] - kn[0][1] ** 2
    if not (det > 0 and 16 * edge * trace * trace < (edge + 16) ** 2 * det):
        return 2, fields
    return 0, fields


def random_box(rng, kind):
    level = int(rng.integers(1, 4))
    amplitude = int(rng.choice([3, 300, 30000, 65535]))
    if kind == "zero":
        box = np.zeros((5, 5, 5), dtype=np.int64)
    elif kind == "near":
        # K_xx K_yy - K_xy^2 is -16 t^2, so det = -64 w t^2 sweeps the near-singular limit.
        box = rng.integers(-50, 51, (5, 5, 5))
        d0 = int(rng.integers(-20000, 20001))
        r = int(rng.integers(256, 2048))
        t = int(rng.integers(1, 9))
        w = int(rng.integers(1, 2048))
        box[:, 1:4, 1:4] = d0
        for axis, total in ((0, r + t), (1, r - t), (2, w)):
            plus = int(rng.integers(-total, total + 1)) // 2
            step = [0, 0, 0]
            step[axis] = 1
            box[2 + step[2], 2 + step[1], 2 + step[0]] = d0 + plus
            box[2 - step[2], 2 - step[1], 2 - step[0]] = d0 + total - plus
        box[2, 3, 3] = d0 + 4 * r
    elif kind == "noise":
        box = rng.integers(-amplitude, amplitude + 1, (5, 5, 5))
    else:
        l, r, c = np.meshgrid(np.arange(5) - 2, np.arange(5) - 2, np.arange(5) - 2, indexing="ij")
        centre = rng.uniform(-1.2, 1.2, 3)
        widths = rng.uniform(0.3, 3.0, 3) * rng.choice([1, -1], 3) if kind == "saddle" else rng.uniform(0.3, 3.0, 3)
        sign = rng.choice([1, -1])
        bowl = (c - centre[0]) ** 2 / widths[0] + (r - centre[1]) ** 2 / widths[1] + (l - centre[2]) ** 2 / widths[2]
        box = np.clip(np.round(sign * amplitude * (1 - 0.05 * bowl)), -65535, 65535).astype(np.int64)
    for l in range(5):
        if not 0 <= level - 2 + l <= 4:
            box[l] = 0
    return box, level


def check_units(model):
    rng = np.random.default_rng(2024)
    lib = model.lib
    y = ctypes.c_int()
    e = ctypes.c_int()
    mismatches = 0
    for _ in range(4000):
        a = int(rng.integers(0, 1 << 62)) >> int(rng.integers(0, 62))
        lib.skr_model_recip(ctypes.c_int64(a), ctypes.byref(y), ctypes.byref(e))
        mismatches += (y.value, e.value) != spec_recip(a)
        b = a >> 22
        lib.skr_model_rsqrt(ctypes.c_int64(b), ctypes.byref(y), ctypes.byref(e))
        mismatches += (y.value, e.value) != spec_rsqrt(b)
        du, dv = (int(v) for v in rng.integers(-(1 << 19), 1 << 19, 2) >> int(rng.integers(0, 19)))
        lib.skr_model_cordic_vector(du, dv, ctypes.byref(y), ctypes.byref(e))
        mismatches += (y.value, e.value) != spec_vector(du, dv)
        angle = int(rng.integers(0, 65536))
        lib.skr_model_cordic_rotate(angle, ctypes.byref(y), ctypes.byref(e))
        mismatches += (y.value, e.value) != spec_rotate(angle)
    check(mismatches == 0, f"arithmetic units: {mismatches} results differ from the specification")

    outcomes = [0] * 5
    fields = (ctypes.c_int * 9)()
    box_type = ctypes.c_int * 125
    for index in range(6000):
        kind = ["near", "noise", "bowl", "saddle"][index % 4] if index % 50 else "zero"
        box, level = random_box(rng, kind)
        x, y0 = int(rng.integers(5, 3835)), int(rng.integers(5, 2155))
        octave = int(rng.integers(0, 4)) if x < 3840 >> 3 and y0 < 2160 >> 3 else 0
        contrast = int(rng.integers(0, 65536)) >> int(rng.integers(0, 16))
        edge = int(rng.integers(0, 256))
        got = lib.skr_model_refine(box_type(*box.ravel().tolist()), x, y0, level, octave, contrast, edge, fields)
        expected, expected_fields = spec_refine(box.tolist(), x, y0, level, octave, contrast, edge)
        outcomes[got] += 1
        same = got == expected
        if same and expected_fields is not None:
            same = list(fields) == expected_fields
        if not same:
            mismatches += 1
    check(mismatches == 0, f"refiner snapshots: {mismatches} differ from the specification")
    check(all(outcomes), f"refiner snapshots reach every outcome: {outcomes}")
    print("units: reciprocal, square root, CORDIC and 6000 refiner snapshots,", "outcomes", outcomes)


def check_keypoints(model, width, height, octaves, seed, fmt10=0):
    name = f"keypoints {width}x{height} seed {seed} fmt10 {fmt10}"
    image = scene(width, height, seed, fmt10)
    writes = register_writes(width, height, octaves, 128, contrast=60, fmt10=fmt10)
    check(model.run(image, writes, fmt10) == 0, name + ": run")
    pyramid = scale_space(image, writes, octaves, fmt10)
    records = model.records()
    position_error = []
    angle_error = []
    byte_error = []
    peak_mismatch = 0
    index = 0
    while index < len(records):
        words = records[index]
        octave = int(words[3] >> 8 & 3)
        level = int(words[3] >> 10 & 3)
        x = float(words[0] & 0xFFFFFF) / 4096 / 2 ** octave
        y = float(words[0] >> 24 | (words[1] & 0xFFFF) << 8) / 4096 / 2 ** octave
        s = float(words[1] >> 16) / 8192
        images = pyramid[octave]
        dog = lambda k, xx, yy: float(images[k + 1][yy, xx] - images[k][yy, xx])
        xf, yf = int(round(x)), int(round(y))
        d0 = dog(level, xf, yf)
        gradient = np.array([dog(level, xf + 1, yf) - dog(level, xf - 1, yf),
                             dog(level, xf, yf + 1) - dog(level, xf, yf - 1),
                             dog(level + 1, xf, yf) - dog(level - 1, xf, yf)]) / 2
        hessian = np.zeros((3, 3))
        hessian[0, 0] = dog(level, xf + 1, yf) + dog(level, xf - 1, yf) - 2 * d0
        hessian[1, 1] = dog(level, xf, yf + 1) + dog(level, xf, yf - 1) - 2 * d0
        hessian[2, 2] = dog(level + 1, xf, yf) + dog(level - 1, xf, yf) - 2 * d0
        hessian[0, 1] = hessian[1, 0] = (dog(level, xf + 1, yf + 1) - dog(level, xf + 1, yf - 1)
                                         - dog(level, xf - 1, yf + 1) + dog(level, xf - 1, yf - 1)) / 4
        hessian[0, 2] = hessian[2, 0] = (dog(level + 1, xf + 1, yf) - dog(level - 1, xf + 1, yf)
                                         - dog(level + 1, xf - 1, yf) + dog(level - 1, xf - 1, yf)) / 4
        hessian[1, 2] = hessian[2, 1] = (dog(level + 1, xf, yf + 1) - dog(level - 1, xf, yf + 1)
                                         - dog(level + 1, xf, yf - 1) + dog(level - 1, xf, yf - 1)) / 4
        offset = -np.linalg.solve(hessian, gradient)
        position_error.append(max(abs(xf + offset[0] - x), abs(yf + offset[1] - y), abs(level + offset[2] - s)))

        count = 1
        while index + count < len(records) and records[index + count][3] >> 16 & 255:
            count += 1
        sampled = images[level].astype(np.float64)
        sigma = 1.6 * 2 ** (s / 3)
        expected = orientation(sampled, x, y, sigma)
        if len(expected) != count:
            peak_mismatch += 1
        else:
            for peak, reference in enumerate(expected):
                got = float(records[index + peak][2] & 0xFFFF) * 360 / 65536
                angle_error.append(abs((got - reference + 180) % 360 - 180))
        if index % 5 == 0:
            angle = float(words[2] & 0xFFFF) * 2 * math.pi / 65536
            reference = descriptor(sampled, x, y, sigma, angle)
            got = np.array([(words[4 + n // 4] >> (8 * (n % 4))) & 255 for n in range(128)])
            byte_error.append(np.abs(reference - got))
        index += count
    keypoints = len(position_error)
    bytes_close = float(np.mean(np.concatenate(byte_error) <= 1)) if byte_error else 0.0
    check(keypoints > 50, f"{name}: {keypoints} keypoints")
    check(max(position_error) <= 2.0 ** -11, f"{name}: position error {max(position_error):.6f}")
    check(peak_mismatch <= keypoints // 50, f"{name}: {peak_mismatch} peak count mismatches")
    check(max(angle_error) <= 1.0, f"{name}: angle error {max(angle_error):.3f} degrees")
    check(bytes_close >= 0.99, f"{name}: {bytes_close:.4f} of descriptor bytes within 1")
    print(f"{name}: {keypoints} keypoints, position error {max(position_error):.6f}, "
          f"angle error {max(angle_error):.3f} degrees, bytes within 1 {bytes_close:.4f}")


def main():
    parser = argparse.ArgumentParser(description="self-check of the bit-exact model")
    parser.add_argument("--model-lib", default="build/model/libskr_model.so")
    args = parser.parse_args()
    model = Model(pathlib.Path(args.model_lib).resolve())

    check_front(model, 256, 128, 3, 64, 0, 1)
    check_front(model, 320, 200, 4, 128, 1, 2)
    check_front(model, 1024, 256, 2, 512, 0, 3)
    check_config(model)
    check_copies(model)
    check_units(model)
    check_stripes(model)
    check_staging(model, 64)
    check_staging(model, 192)
    check_builds(model)
    check_refiner(model, 11, 2.0, 60, 0xA0)
    check_refiner(model, 5, 3.0, 20, 0x50)
    check_refiner(model, 7, 1.5, 3000, 0xFF)
    check_keypoints(model, 384, 192, 3, 11)
    check_keypoints(model, 256, 256, 2, 12, fmt10=1)

    if failures:
        print(len(failures), "checks failed")
        sys.exit(1)
    print("model self-check passed")


if __name__ == "__main__":
    main()
