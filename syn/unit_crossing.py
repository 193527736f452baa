#!/usr/bin/env python3
import collections
import re
import sys


# The unit of an instance is its first level of hierarchy, or its second
# inside the keypoint path, where generate blocks are passed by. The timing
# script groups the registers by the same rule.
def unit(pin):
    parts = pin.replace("\\", "").rsplit("/", 1)[0].split(".")
    if len(parts) == 1:
        return "top"
    if parts[0] != "u_kp_path":
        return parts[0]
    inner = [part for part in parts[1:-1] if not part.startswith("g_")]
    return "u_kp_path." + inner[0] if inner else "u_kp_path"


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: unit_crossing.py REPORT")
    path = sys.argv[1]
    inside = collections.Counter()
    worst_crossing = 0
    crossing = {}
    per_endpoint = collections.Counter()
    limits = {}
    start_units = []
    errors = []
    section = None
    sections = set()
    finished = False
    try:
        lines = open(path, encoding="utf-8").readlines()
    except OSError as error:
        sys.exit(f"unit crossing: {error}")
    for number, line in enumerate(lines, 1):
        words = line.split()
        if finished:
            errors.append(f"{path}:{number}: text after the end of the report")
            break
        if not words or words[0] in ("Startpoint", "No") or set(line.strip()) == {"-"}:
            continue
        if line.startswith("inside units,"):
            section = "inside"
            sections.add(section)
            continue
        header = re.fullmatch(r"start unit (\S+): (.*)", line.strip())
        if header:
            section = header.group(1)
            counts = re.fullmatch(r"[0-9]+ register clock pins, [0-9]+ endpoints outside it, "
                                  r"([0-9]+) paths per endpoint", header.group(2))
            if counts:
                limits[section] = int(counts.group(1))
            else:
                errors.append(f"start unit {section}: {header.group(2)}")
            start_units.append(section)
            continue
        if line.strip() == "end of report":
            finished = True
            continue
        points = [word for word in words[:-1] if not word.startswith("(")]
        if section is None or len(points) != 2 or not re.fullmatch(r"-?[0-9.]+", words[-1]):
            sys.exit(f"{path}:{number}: cannot parse '{line.rstrip()}'")
        slack = float(words[-1])
        start, end = unit(points[0]), unit(points[1])
        if section == "inside":
            if start == end:
                inside[start] += 1
            else:
                worst_crossing += 1
        elif start != section or end == section:
            errors.append(f"{path}:{number}: path outside the units of its section {section}")
        else:
            per_endpoint[section, points[1]] += 1
            pair = (points[0], points[1])
            crossing[pair] = min(slack, crossing.get(pair, slack))

    if "inside" not in sections or not start_units or not finished:
        errors.append(f"{path}: the report is incomplete")
    print(f"failing flop-to-flop endpoints, by their worst path: {sum(inside.values()) + worst_crossing}")
    for name, count in inside.most_common():
        print(f"  inside {name}: {count}")
    print(f"  crossing a unit boundary: {worst_crossing}")
    full = [key for key, count in per_endpoint.items() if count >= limits.get(key[0], 0)]
    limit = max(limits.values(), default=0)
    print(f"failing flop-to-flop paths across a unit boundary, from each of {len(start_units)} start units "
          f"to every register of another unit, up to {limit} paths per endpoint: {sum(per_endpoint.values())}, "
          f"between {len(crossing)} pairs of start flop and endpoint")
    if full:
        print(f"  {len(full)} endpoints reach the path count, so further failing paths into them may be left out")
    by_unit = collections.Counter(unit(start) for start, _ in crossing)
    for name, count in by_unit.most_common():
        print(f"  from {name}: {count} pairs")
    for slack, start, end in sorted((slack, *pair) for pair, slack in crossing.items())[:20]:
        print(f"    {slack:9.1f} {start} -> {end}")
    for error in errors:
        print(f"unit crossing: {error}")
    return 1 if crossing or worst_crossing or errors else 0


if __name__ == "__main__":
    sys.exit(main())
