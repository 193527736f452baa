import ctypes
import pathlib

import numpy as np

from pgm import read_pgm

# MEMORY PLAN
IN_ADDR = 0x0100_0000
BASE_ADDR = 0x0400_0000  # octave o at BASE_ADDR + (o - 1) BASE_STRIDE
BASE_STRIDE = 0x0100_0000
RING_ADDR = 0x0800_0000
RING_SIZE = 0xFFFF
STAGE_ADDR = 0x1000_0000
STAGE_SIZE = 16384

REG_IN_ADDR_LO = 0x040
REG_IN_ADDR_HI = 0x044
REG_IN_PITCH = 0x048
REG_FRAME_SIZE = 0x04C
REG_FORMAT = 0x050
REG_RING_BASE_LO = 0x068
REG_RING_BASE_HI = 0x06C
REG_RING_SIZE = 0x070
REG_STAGE_BASE_LO = 0x074
REG_STAGE_BASE_HI = 0x078
REG_STAGE_SIZE = 0x07C
REG_BASE1_ADDR_LO = 0x080


def align16(value):
    return (value + 15) & ~15


def frame_writes(width, height, fmt10):
    pitch = align16(width * (2 if fmt10 else 1))
    writes = [
        (REG_IN_ADDR_LO, IN_ADDR), (REG_IN_ADDR_HI, 0), (REG_IN_PITCH, pitch),
        (REG_FRAME_SIZE, width | height << 16), (REG_FORMAT, 1 if fmt10 else 0),
        (REG_RING_BASE_LO, RING_ADDR), (REG_RING_BASE_HI, 0), (REG_RING_SIZE, RING_SIZE),
        (REG_STAGE_BASE_LO, STAGE_ADDR), (REG_STAGE_BASE_HI, 0), (REG_STAGE_SIZE, STAGE_SIZE),
    ]
    for octave in range(1, 4):
        offset = REG_BASE1_ADDR_LO + 16 * (octave - 1)
        writes += [(offset, BASE_ADDR + (octave - 1) * BASE_STRIDE), (offset + 4, 0),
                   (offset + 8, align16(2 * (width >> octave)))]
    return writes


class BitExactModel:
    def __init__(self, library):
        path = pathlib.Path(library)
        if not path.exists():
            raise FileNotFoundError(f"bit-exact model library {path} is missing")
        self.lib = ctypes.CDLL(str(path.resolve()))
        self.lib.skr_mem_load_pgm.argtypes = [ctypes.c_char_p, ctypes.c_int64, ctypes.c_int, ctypes.c_int]
        self.lib.skr_model_reg_write.argtypes = [ctypes.c_int, ctypes.c_int]
        self.lib.skr_model_gauss.argtypes = [ctypes.c_int] * 4
        self.lib.skr_model_record_word.argtypes = [ctypes.c_int, ctypes.c_int]

    def run(self, scene, registers, desc_en=1, budget_en=1, candidate_records=False):
        pixels, maxval = read_pgm(scene)
        height, width = pixels.shape
        fmt10 = maxval > 255
        self.lib.skr_model_reset()
        self.lib.skr_model_set_candidate_records(1 if candidate_records else 0)
        for offset, value in list(registers.items()) + frame_writes(width, height, fmt10):
            self.lib.skr_model_reg_write(offset, ctypes.c_int32(value & 0xFFFFFFFF).value)
        self.lib.skr_mem_clear()
        pitch = align16(width * (2 if fmt10 else 1))
        size = self.lib.skr_mem_load_pgm(str(scene).encode(), IN_ADDR, pitch, 1 if fmt10 else 0)
        if size < 0:
            raise RuntimeError(f"bit-exact model could not load {scene}")
        code = self.lib.skr_model_run(desc_en, budget_en)
        if code != 0:
            raise RuntimeError(f"bit-exact model refused {scene} with configuration code {code}")
        return width, height

    def gauss(self, octave, scale, width, height):
        image = np.empty((height, width), dtype=np.int64)
        fetch = self.lib.skr_model_gauss
        for y in range(height):
            image[y] = [fetch(octave, scale, x, y) for x in range(width)]
        if image.min() < 0:
            raise RuntimeError(f"bit-exact model has no scale image {scale} of octave {octave}")
        return image

    def records(self, desc_en=1):
        words = 36 if desc_en else 4
        count = self.lib.skr_model_record_count()
        data = np.empty((count, words), dtype=np.uint32)
        for index in range(count):
            for word in range(words):
                data[index, word] = self.lib.skr_model_record_word(index, word) & 0xFFFFFFFF
        return data.view(np.uint8).reshape(count, 4 * words)
