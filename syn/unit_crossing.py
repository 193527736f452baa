#!/usr/bin/env python3
import collections
import re
import sys


# The unit of an instance is its first level of hierarchy, or its second
# inside the keypoint path, where generate blocks are passed by.
def unit(name):
    parts = name.replace("\\", "").split(".")
    if len(parts) == 1:
        return "top"
    if parts[0] != "u_kp_path":
        return parts[0]
    inner = [part for part in parts[1:-1] if not part.startswith("g_")]
    return "u_kp_path." + (inner[0] if inner else parts[1])


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: unit_crossing.py REPORT")
    inside = collections.Counter()
    crossing = []
    rows = 0
    with open(sys.argv[1], encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words or words[0] in ("Startpoint", "No") or set(line.strip()) == {"-"}:
                continue
            points = [word for word in words[:-1] if not word.startswith("(")]
            if len(points) != 2 or not re.fullmatch(r"-?[0-9.]+", words[-1]):
                sys.exit(f"{sys.argv[1]}:{number}: cannot parse '{line.rstrip()}'")
            rows += 1
            start, end = unit(points[0]), unit(points[1])
            if start == end:
                inside[start] += 1
            else:
                crossing.append((float(words[-1]), points[0], points[1]))

    print(f"failing flop-to-flop endpoints: {rows}")
    for name, count in inside.most_common():
        print(f"  inside {name}: {count}")
    print(f"  crossing a unit boundary: {len(crossing)}")
    for slack, start, end in sorted(crossing)[:20]:
        print(f"    {slack:9.1f} {start} -> {end}")
    return 1 if crossing else 0


if __name__ == "__main__":
    sys.exit(main())
