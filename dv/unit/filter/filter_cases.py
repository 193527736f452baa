#!/usr/bin/env python3
import argparse
import json
import pathlib
import sys

import numpy as np
from scipy import ndimage

MODEL_PY = pathlib.Path(__file__).resolve().parents[2] / "model" / "py"

NUM_SCALES = 6
TAPS_HALF = 16
KERNEL_SUM = 65536
REACH = 15
HALO = 56
MARGIN = 40
REG_COEF = 0x400
PIX_MAX = 65535
ROW_W = 13
COL_W = 13


# KERNEL BANKS
def random_kernel(rng):
    coefs = np.zeros(TAPS_HALF, dtype=np.int64)
    used = rng.integers(1, TAPS_HALF)
    raw = rng.random(used) ** rng.uniform(0.5, 3.0)
    share = rng.uniform(0.05, 1.0) * (KERNEL_SUM // 2)
    side = np.floor(raw / raw.sum() * share).astype(np.int64)
    taps = rng.choice(np.arange(1, TAPS_HALF), size=used, replace=False)
    coefs[taps] = side
    coefs[0] = KERNEL_SUM - 2 * coefs[1:].sum()
    return coefs


def single_tap_kernel(tap):
    coefs = np.zeros(TAPS_HALF, dtype=np.int64)
    if tap == 0:
        coefs[0] = KERNEL_SUM
    else:
        coefs[tap] = KERNEL_SUM // 2
    return coefs


def flat_kernel():
    # 31 taps of 2114 and the remainder in the centre
    coefs = np.full(TAPS_HALF, 2114, dtype=np.int64)
    coefs[0] = KERNEL_SUM - 2 * coefs[1:].sum()
    return coefs


def set_file_bank(path, bank):
    regs = {}
    for line in path.read_text().split("\n"):
        fields = line.split()
        if len(fields) == 2:
            regs[int(fields[0], 16)] = int(fields[1], 16)
    coefs = np.zeros((NUM_SCALES, TAPS_HALF), dtype=np.int64)
    for scale in range(NUM_SCALES):
        for tap in range(TAPS_HALF):
            coefs[scale, tap] = regs[REG_COEF + 0x200 * bank + 0x40 * scale + 4 * tap]
    return coefs


def make_bank(kind, rng, cases):
    if kind == "random":
        bank = [random_kernel(rng) for _ in range(NUM_SCALES)]
    elif kind == "identity_mix":
        bank = [single_tap_kernel(0), random_kernel(rng), single_tap_kernel(1),
                single_tap_kernel(15), flat_kernel(), random_kernel(rng)]
    elif kind == "extreme":
        bank = [single_tap_kernel(1), single_tap_kernel(15), flat_kernel(),
                single_tap_kernel(7), random_kernel(rng), single_tap_kernel(0)]
    elif kind == "gauss":
        return set_file_bank(cases / "standard.set", 0)
    else:
        raise ValueError(f"unknown bank {kind}")
    return np.array(bank, dtype=np.int64)


# IMAGES
def make_image(kind, width, height, rng):
    if kind == "random":
        return rng.integers(0, PIX_MAX + 1, size=(height, width), dtype=np.int64)
    if kind == "flat":
        return np.full((height, width), int(rng.integers(0, PIX_MAX + 1)), dtype=np.int64)
    if kind == "checker":
        rows, cols = np.indices((height, width))
        return ((rows + cols) % 2) * PIX_MAX
    if kind == "impulse":
        image = np.zeros((height, width), dtype=np.int64)
        spots = [(0, 0), (height - 1, width - 1), (height // 2, width // 2),
                 (1, width - 2), (height - 2, 1)]
        spots += [(int(rng.integers(0, height)), int(rng.integers(0, width))) for _ in range(4)]
        for row, col in spots:
            image[row, col] = PIX_MAX
        return image
    raise ValueError(f"unknown image {kind}")


def stripes(width, stripe_w):
    return [(x0, min(x0 + stripe_w, width)) for x0 in range(0, width, stripe_w)]


# STIMULUS
def write_stream(out, image, x0, xe):
    height, width = image.shape
    cols = np.arange(x0 - HALO, xe + HALO)
    last_row = height + REACH - 1
    for row in range(-REACH, height + REACH):
        line = image[min(max(row, 0), height - 1), np.clip(cols, 0, width - 1)]
        pairs = len(cols) // 2
        for pair in range(pairs):
            sol = int(pair == 0)
            eol = int(pair == pairs - 1)
            sos = int(sol and row == -REACH)
            eos = int(eol and row == last_row)
            out.write(f"P {sos} {eos} {sol} {eol} {x0} {xe} {row} {cols[2 * pair]} "
                      f"{line[2 * pair]} {line[2 * pair + 1]}\n")


# BIT-EXACT MODEL FRAMES
def model_frame(frame, cases_dir, model_lib):
    """Octave base, bank and scale images of a scene as the C model computes them."""
    sys.dont_write_bytecode = True
    sys.path.insert(0, str(MODEL_PY))
    from cmodel import BitExactModel
    from settings import Settings

    settings = Settings.load(cases_dir / frame["settings"])
    model = BitExactModel(model_lib)
    width, height = model.run(cases_dir / frame["scene"], settings.registers)
    octave = frame["octave"]
    if octave >= max(settings.octaves, 1):
        raise ValueError(f"{frame['settings']} runs no octave {octave}")
    octave_w = width >> octave
    octave_h = height >> octave
    if octave == 0:
        from pgm import read_pgm
        pixels, maxval = read_pgm(cases_dir / frame["scene"])
        base = (pixels & 0x3FF) << 6 if maxval > 255 else (pixels & 0xFF) << 8
    else:
        prev = model.gauss(octave - 1, 3, width >> (octave - 1), height >> (octave - 1))
        base = prev[0:2 * octave_h:2, 0:2 * octave_w:2]
    bank = np.array(settings.kernels[0 if octave == 0 else 1], dtype=np.int64)
    gauss = np.stack([model.gauss(octave, scale, octave_w, octave_h)
                      for scale in range(NUM_SCALES)])
    return base.astype(np.int64), bank, gauss


def generate(args):
    cases = pathlib.Path(args.cases).resolve()
    frame_list = json.loads(cases.read_text())["frames"]
    out_dir = pathlib.Path(args.out)
    out_dir.mkdir(parents=True, exist_ok=True)
    saved = {}
    bank = None
    with open(out_dir / "stim.txt", "w") as out:
        for index, frame in enumerate(frame_list):
            if "scene" in frame:
                if not args.model_lib:
                    raise ValueError("a scene frame needs --model-lib")
                image, new_bank, gauss = model_frame(frame, cases.parent, args.model_lib)
                saved[f"model{index}"] = gauss
            else:
                rng = np.random.default_rng(frame["seed"])
                new_bank = None
                if frame["bank"] != "same" or bank is None:
                    new_bank = make_bank(frame["bank"], rng, cases.parent)
                image = make_image(frame["image"], frame["width"], frame["height"], rng)
            if new_bank is not None and (bank is None or not np.array_equal(new_bank, bank)):
                bank = new_bank
                out.write("K " + " ".join(str(c) for c in bank.reshape(-1)) + "\n")
            for x0, xe in stripes(image.shape[1], frame["stripe"]):
                write_stream(out, image, x0, xe)
            saved[f"image{index}"] = image
            saved[f"bank{index}"] = bank
            saved[f"stripe{index}"] = np.array(frame["stripe"])
        out.write("E\n")
    np.savez(out_dir / "frames.npz", count=len(frame_list), **saved)
    print(f"filter_cases: {len(frame_list)} frames written to {out_dir}")
    return 0


# INTEGER REFERENCE
def gauss_exact(image, coefs):
    """G_s over rows [0, H) and columns [-MARGIN, W + MARGIN), per the algorithm spec."""
    height, width = image.shape
    span = MARGIN + REACH
    base = np.pad(image, ((REACH, REACH), (span, span)), mode="edge")
    vert = coefs[0] * base[REACH:REACH + height]
    for tap in range(1, TAPS_HALF):
        vert = vert + coefs[tap] * (base[REACH - tap:REACH - tap + height] +
                                    base[REACH + tap:REACH + tap + height])
    vert = (vert + (1 << 15)) >> 16
    out_w = width + 2 * MARGIN
    horz = coefs[0] * vert[:, REACH:REACH + out_w]
    for tap in range(1, TAPS_HALF):
        horz = horz + coefs[tap] * (vert[:, REACH - tap:REACH - tap + out_w] +
                                    vert[:, REACH + tap:REACH + tap + out_w])
    return (horz + (1 << 15)) >> 16


def gauss_double(image, coefs):
    taps = np.concatenate([coefs[:0:-1], coefs]).astype(np.float64) / KERNEL_SUM
    base = np.pad(image.astype(np.float64), ((0, 0), (HALO, HALO)), mode="edge")
    vert = ndimage.correlate1d(base, taps, axis=0, mode="nearest")
    horz = ndimage.correlate1d(vert, taps, axis=1, mode="nearest")
    return horz[:, HALO - MARGIN:HALO - MARGIN + image.shape[1] + 2 * MARGIN]


def expected_stream(image, bank, stripe_w):
    height, width = image.shape
    exact = np.stack([gauss_exact(image, bank[s]) for s in range(NUM_SCALES)])
    double = np.stack([gauss_double(image, bank[s]) for s in range(NUM_SCALES)])
    # The float result must agree with the exact one to within one LSB everywhere.
    model_err = np.abs(exact - double).max()
    rows = []
    for x0, xe in stripes(width, stripe_w):
        first = x0 - MARGIN
        last = xe + MARGIN - 2
        for y in range(height):
            for x in range(first, last + 1, 2):
                sol = int(x == first)
                eol = int(x == last)
                sos = int(sol and y == 0)
                eos = int(eol and y == height - 1)
                rows.append((sos, eos, sol, eol, x0, xe, y, x))
    return rows, exact, double, model_err


def to_signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def check(args):
    out_dir = pathlib.Path(args.out)
    frames = np.load(out_dir / "frames.npz")
    dump_path = pathlib.Path(args.dump)
    if not dump_path.exists():
        print(f"FAIL filter check: no output dump {dump_path}")
        return 1
    dump = [line.split() for line in dump_path.read_text().split("\n") if line.strip()]
    errors = 0
    exact_fail = 0
    double_fail = 0
    worst = 0.0
    position = 0
    total_samples = 0
    model_frames = 0
    model_samples = 0
    cmodel_fail = 0
    for index in range(int(frames["count"])):
        image = frames[f"image{index}"]
        bank = frames[f"bank{index}"]
        stripe_w = int(frames[f"stripe{index}"])
        rows, exact, double, model_err = expected_stream(image, bank, stripe_w)
        if model_err > 1.0:
            print(f"FAIL frame {index}: integer reference {model_err:.3f} LSB from SciPy")
            errors += 1
        cmodel = frames[f"model{index}"] if f"model{index}" in frames.files else None
        if cmodel is not None:
            # The C model covers in-frame positions only, and must agree with our reference.
            inner = exact[:, :, MARGIN:MARGIN + image.shape[1]]
            if not np.array_equal(inner, cmodel):
                print(f"FAIL frame {index}: integer reference differs from the C model in "
                      f"{np.count_nonzero(inner != cmodel)} samples")
                errors += 1
            model_frames += 1
        for tag in rows:
            if position >= len(dump):
                print(f"FAIL frame {index}: output stream ends early at sample {position}")
                return 1
            got = [int(v) for v in dump[position]]
            got[6] = to_signed(got[6], ROW_W)
            got[7] = to_signed(got[7], COL_W)
            position += 1
            if tuple(got[:8]) != tag:
                errors += 1
                if errors <= 10:
                    print(f"FAIL frame {index}: position {got[:8]} expected {list(tag)}")
                continue
            y = tag[6]
            x = tag[7]
            for scale in range(NUM_SCALES):
                for lane in range(2):
                    value = got[8 + 2 * scale + lane]
                    want = int(exact[scale, y, x + lane + MARGIN])
                    real = double[scale, y, x + lane + MARGIN]
                    total_samples += 1
                    worst = max(worst, abs(value - real))
                    in_frame = 0 <= x + lane < image.shape[1]
                    if cmodel is not None and in_frame:
                        model_samples += 1
                        if value != int(cmodel[scale, y, x + lane]):
                            cmodel_fail += 1
                            if cmodel_fail <= 10:
                                print(f"FAIL frame {index} scale {scale} (x {x + lane}, y {y}): "
                                      f"{value}, C model {int(cmodel[scale, y, x + lane])}")
                    if value != want:
                        exact_fail += 1
                        if exact_fail <= 10:
                            print(f"FAIL frame {index} scale {scale} (x {x + lane}, y {y}): "
                                  f"{value} expected {want}")
                    if abs(value - real) > 1.0:
                        double_fail += 1
                        if double_fail <= 10:
                            print(f"FAIL frame {index} scale {scale} (x {x + lane}, y {y}): "
                                  f"{value} is {abs(value - real):.3f} LSB from {real:.3f}")
    if position != len(dump):
        print(f"FAIL {len(dump) - position} extra output samples")
        errors += 1
    errors += exact_fail + double_fail + cmodel_fail
    print(f"filter check: {position} pairs, {total_samples} samples, "
          f"{exact_fail} exact mismatches, {double_fail} beyond one LSB of SciPy "
          f"(worst {worst:.3f}), {model_samples} samples of {model_frames} frames against "
          f"the C model with {cmodel_fail} mismatches, {errors} errors")
    if errors or total_samples == 0 or (args.need_model and model_samples == 0):
        print("FAIL filter check")
        return 1
    print("PASS filter check")
    return 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    gen = sub.add_parser("gen", help="pixel pair stream of the fetcher for a frame list")
    gen.add_argument("--cases", required=True)
    gen.add_argument("--out", required=True)
    gen.add_argument("--model-lib", help="bit-exact C model library, for scene frames")
    chk = sub.add_parser("check", help="output dump against the integer reference and SciPy")
    chk.add_argument("--out", required=True)
    chk.add_argument("--dump", required=True)
    chk.add_argument("--need-model", action="store_true",
                     help="fail unless some samples were compared with the C model")
    args = parser.parse_args()
    try:
        return generate(args) if args.command == "gen" else check(args)
    except Exception as error:  # a check that cannot run fails
        print(f"FAIL filter_cases {args.command} could not run: {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
