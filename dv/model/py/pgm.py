import pathlib

import numpy as np


def write_pgm(path, image, maxval):
    image = np.asarray(image)
    if image.min() < 0 or image.max() > maxval:
        raise ValueError(f"{path}: sample outside 0..{maxval}")
    height, width = image.shape
    header = f"P5\n{width} {height}\n{maxval}\n".encode("ascii")
    dtype = np.uint8 if maxval < 256 else np.dtype(">u2")
    pathlib.Path(path).write_bytes(header + image.astype(dtype).tobytes())


def read_pgm(path):
    data = pathlib.Path(path).read_bytes()
    fields = []
    position = 0
    while len(fields) < 4:
        while data[position:position + 1].isspace():
            position += 1
        if data[position:position + 1] == b"#":
            while data[position:position + 1] not in (b"\n", b""):
                position += 1
            continue
        start = position
        while not data[position:position + 1].isspace():
            position += 1
        fields.append(data[start:position])
    position += 1
    if fields[0] != b"P5":
        raise ValueError(f"{path}: not a binary PGM")
    width, height, maxval = (int(field) for field in fields[1:])
    dtype = np.uint8 if maxval < 256 else np.dtype(">u2")
    count = width * height
    image = np.frombuffer(data, dtype=dtype, count=count, offset=position)
    return image.reshape(height, width).astype(np.int64), maxval
