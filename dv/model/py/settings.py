#!/usr/bin/env python3
import argparse
import math
import pathlib
import sys

import numpy as np

# REGISTER OFFSETS
REG_OCTAVES = 0x054
REG_STRIPE_W = 0x058
REG_CONTRAST = 0x05C
REG_EDGE_RATIO = 0x060
REG_BUDGET = 0x064
REG_COEF = 0x400

NUM_BANKS = 2
NUM_SCALES = 6
TAPS_HALF = 16
KERNEL_SUM = 65536

# SCALE SPACE
SIGMA_BASE = 1.6
SIGMA_INPUT = 0.5  # blur assumed in the octave-0 base

# STANDARD VALUES
# 0.03 of the range (Lowe) split over the three intervals of an octave,
# which is how common implementations scale it: 0.01 x 65535.
CONTRAST_DEFAULT = 655
EDGE_RATIO_DEFAULT = 0xA0  # 10.0 in Q4.4
OCTAVES_DEFAULT = 4
STRIPE_W_DEFAULT = 256
BUDGET_DEFAULT = 0

CASES = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases"


def coef_offset(bank, scale, tap):
    return REG_COEF + 0x200 * bank + 0x40 * scale + 4 * tap


def scale_sigma(scale):
    return SIGMA_BASE * 2.0 ** (scale / 3.0)


def added_sigma(bank, scale):
    carried = SIGMA_INPUT if bank == 0 else SIGMA_BASE
    return math.sqrt(max(scale_sigma(scale) ** 2 - carried**2, 0.0))


def quantize_kernel(sigma):
    if sigma < 1e-9:
        coefs = np.zeros(TAPS_HALF, dtype=np.int64)
        coefs[0] = KERNEL_SUM
        return coefs

    # sampled Gaussian, truncated at 15 taps each side
    taps = np.arange(TAPS_HALF, dtype=np.float64)
    weights = np.exp(-0.5 * (taps / sigma) ** 2)
    weights /= weights[0] + 2.0 * weights[1:].sum()
    ideal = weights * KERNEL_SUM
    coefs = np.floor(ideal + 0.5).astype(np.int64)

    # The side taps count twice in the sum, so the residue is settled two at
    # a time on the side taps whose rounding lost (or gained) the most, and a
    # last odd unit goes to c0. Ties go to the tap nearer the centre.
    residue = KERNEL_SUM - int(coefs[0] + 2 * coefs[1:].sum())
    while abs(residue) >= 2:
        step = 1 if residue > 0 else -1
        error = (ideal[1:] - coefs[1:]) * step
        tap = 1 + int(np.argmax(error))
        coefs[tap] += step
        residue -= 2 * step
    coefs[0] += residue

    assert coefs[0] + 2 * coefs[1:].sum() == KERNEL_SUM
    assert 0 <= coefs[0] < 1 << 17 and np.all((coefs[1:] >= 0) & (coefs[1:] < 1 << 16))
    return coefs


def standard_kernels():
    kernels = np.zeros((NUM_BANKS, NUM_SCALES, TAPS_HALF), dtype=np.int64)
    for bank in range(NUM_BANKS):
        for scale in range(NUM_SCALES):
            kernels[bank, scale] = quantize_kernel(added_sigma(bank, scale))
    return kernels


def register_writes(octaves=OCTAVES_DEFAULT, stripe_w=STRIPE_W_DEFAULT,
                    contrast=CONTRAST_DEFAULT, edge_ratio=EDGE_RATIO_DEFAULT,
                    budget=BUDGET_DEFAULT, kernels=None):
    if kernels is None:
        kernels = standard_kernels()
    writes = [
        (REG_OCTAVES, octaves),
        (REG_STRIPE_W, stripe_w),
        (REG_CONTRAST, contrast),
        (REG_EDGE_RATIO, edge_ratio),
        (REG_BUDGET, budget),
    ]
    for bank in range(NUM_BANKS):
        for scale in range(NUM_SCALES):
            for tap in range(TAPS_HALF):
                writes.append((coef_offset(bank, scale, tap), int(kernels[bank, scale, tap])))
    return writes


# FILE FORMAT
def format_settings(writes):
    return "".join(f"{offset:03x} {value:08x}\n" for offset, value in writes)


def read_settings(path):
    registers = {}
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        fields = line.split("#", 1)[0].split()
        if not fields:
            continue
        if len(fields) != 2:
            raise ValueError(f"{path}:{number}: expected 'offset value'")
        registers[int(fields[0], 16)] = int(fields[1], 16)
    return registers


def kernels_from_registers(registers):
    kernels = np.zeros((NUM_BANKS, NUM_SCALES, TAPS_HALF), dtype=np.int64)
    for bank in range(NUM_BANKS):
        for scale in range(NUM_SCALES):
            for tap in range(TAPS_HALF):
                mask = 0x1FFFF if tap == 0 else 0xFFFF
                kernels[bank, scale, tap] = registers.get(coef_offset(bank, scale, tap), 0) & mask
    return kernels


class Settings:
    def __init__(self, registers):
        self.registers = dict(registers)
        self.octaves = registers.get(REG_OCTAVES, 0) & 0x7
        self.stripe_w = registers.get(REG_STRIPE_W, 0) & 0x3FF
        self.contrast = registers.get(REG_CONTRAST, 0) & 0xFFFF
        self.edge_ratio = (registers.get(REG_EDGE_RATIO, 0) & 0xFF) / 16.0
        self.budget = registers.get(REG_BUDGET, 0) & 0xF
        self.kernels = kernels_from_registers(registers)

    @classmethod
    def load(cls, path):
        return cls(read_settings(path))


# STANDARD SETS
VARIANTS = {
    "standard": {},
    "one_octave": {"octaves": 1},
    "budget4": {"budget": 4},
    "low_contrast": {"contrast": 64},
}


def main():
    parser = argparse.ArgumentParser(description="Write the standard register settings.")
    parser.add_argument("--out", type=pathlib.Path, default=CASES)
    parser.add_argument("--check", action="store_true",
                        help="compare with the files in --out instead of writing them")
    args = parser.parse_args()

    failed = False
    for name, overrides in VARIANTS.items():
        path = args.out / f"{name}.set"
        text = format_settings(register_writes(**overrides))
        if args.check:
            if not path.exists() or path.read_text() != text:
                print(f"settings: {path} differs from its generator")
                failed = True
        else:
            args.out.mkdir(parents=True, exist_ok=True)
            path.write_text(text)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
