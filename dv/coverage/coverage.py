#!/usr/bin/env python3
import argparse
import fnmatch
import os
import sys
from collections import defaultdict

LINE_TYPES = {"line", "branch"}
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
COVER_TYPES = {"user", "covergroup"}
COVER_FOLDERS = ("rtl/", "dv/coverage/", "dv/tb/")
EXCLUSION_COLUMNS = ["pattern", "lines", "kind", "reason"]


def fail(message):
    print(f"coverage: FAILED, {message}")
    sys.exit(1)


def parse_point(text, path, number):
    """Fields and count of one 'C' line of a Verilator coverage file."""
    if not text.startswith("C '") or text.count("'") != 2:
        fail(f"{path}:{number} is not a coverage point")
    body, _, count = text[3:].rpartition("'")
    fields = {}
    for item in body.split("\x01")[1:]:
        key, separator, value = item.partition("\x02")
        if not separator:
            fail(f"{path}:{number} has a field without a value")
        fields[key] = value
    try:
        return fields, int(count)
    except ValueError:
        fail(f"{path}:{number} has no count")


def read_points(paths, root):
    points = defaultdict(int)
    for path in paths:
        if not os.path.isfile(path):
            fail(f"no coverage data at {path}")
        with open(path, encoding="utf-8", errors="strict") as handle:
            lines = handle.read().split("\n")
        if not lines or not lines[0].startswith("# SystemC::Coverage"):
            fail(f"{path} is not a Verilator coverage file")
        for number, text in enumerate(lines[1:], start=2):
            if not text.strip():
                continue
            fields, count = parse_point(text, path, number)
            if "f" not in fields or "t" not in fields or "l" not in fields:
                fail(f"{path}:{number} lacks a file, type or line")
            name = os.path.relpath(os.path.normpath(os.path.join(root, fields["f"])), root)
            if name.startswith(".."):
                continue
            # Instances and runs of one point are merged, so a point counts once.
            key = (name, fields["t"], int(fields["l"]), fields.get("n", ""),
                   fields.get("o", ""), fields.get("S", ""), fields.get("bin", ""),
                   fields["h"] if fields["t"] in COVER_TYPES else "")
            points[key] += count
    return points


def span_lines(span, line):
    if not span:
        return [line]
    numbers = []
    for part in span.split(","):
        first, _, last = part.partition("-")
        numbers.extend(range(int(first), int(last or first) + 1))
    return numbers


def read_exclusions(path):
    rules = []
    if not os.path.exists(path):
        fail(f"no exclusion table at {path}")
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, start=1):
            columns = text.rstrip("\n").split("\t")
            if not text.strip() or (number == 1 and columns == EXCLUSION_COLUMNS):
                continue
            if len(columns) != 4 or not columns[3].strip():
                fail(f"{path}:{number} needs a file pattern, lines, a kind and a reason")
            pattern, lines, kind, reason = columns
            if kind not in ("line", "branch", "all"):
                fail(f"{path}:{number} has the kind {kind}, not line, branch or all")
            if lines == "*":
                low, high = 0, sys.maxsize
            else:
                first, _, last = lines.partition("-")
                low, high = int(first), int(last or first)
            rules.append({"pattern": pattern, "low": low, "high": high, "kind": kind,
                          "reason": reason.strip(), "used": 0})
    return rules


def excluded(rules, name, line, kind):
    for rule in rules:
        if (rule["kind"] in (kind, "all") and rule["low"] <= line <= rule["high"]
                and fnmatch.fnmatch(name, rule["pattern"])):
            rule["used"] += 1
            return True
    return False


def unit_of(name):
    parts = name.split("/")
    return parts[1] if len(parts) > 2 else "rtl"


def ranges(numbers):
    numbers = sorted(numbers)
    groups = []
    for number in numbers:
        if groups and number == groups[-1][1] + 1:
            groups[-1][1] = number
        else:
            groups.append([number, number])
    return ",".join(str(low) if low == high else f"{low}-{high}" for low, high in groups)


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description="Line, branch and cover point figures from Verilator coverage files.")
    parser.add_argument("--root", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--target", type=float, default=90.0, help="percent of lines and of branches")
    parser.add_argument("--report", required=True, help="file for the uncovered lines and branches")
    parser.add_argument("data", nargs="+")
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    points = read_points(args.data, root)
    rules = read_exclusions(args.exclusions)

    # LINES AND BRANCHES
    line_hits = defaultdict(int)
    branches = defaultdict(int)
    covers = {}
    for (name, kind, line, column, comment, span, bin_name, hierarchy), count in points.items():
        if kind in COVER_TYPES:
            if name.startswith(COVER_FOLDERS):
                # An unnamed cover property is known by its place.
                if kind == "covergroup":
                    label = hierarchy
                elif comment and comment != "cover":
                    label = comment
                else:
                    label = f"{os.path.basename(name)}:{line}"
                covers[(name, line, label)] = covers.get((name, line, label), 0) + count
            continue
        if kind not in LINE_TYPES or not name.startswith("rtl/"):
            continue
        for number in span_lines(span, line):
            if not excluded(rules, name, number, "line"):
                line_hits[(name, number)] += count
        if comment in BRANCH_KINDS and not excluded(rules, name, line, "branch"):
            branches[(name, line, column, comment)] += count

    if not line_hits:
        fail("no RTL line in the coverage data")

    units = defaultdict(lambda: [0, 0, 0, 0])
    files = defaultdict(lambda: [[], []])
    for (name, number), count in line_hits.items():
        units[unit_of(name)][1] += 1
        if count:
            units[unit_of(name)][0] += 1
        else:
            files[name][0].append(number)
    for (name, line, column, comment), count in branches.items():
        units[unit_of(name)][3] += 1
        if count:
            units[unit_of(name)][2] += 1
        else:
            files[name][1].append(f"{line}:{comment}")

    # REPORT
    totals = [sum(figures[index] for figures in units.values()) for index in range(4)]
    print(f"{'unit':<10} {'lines':>15} {'branches':>15}")
    for unit in sorted(units):
        hit, total, branch_hit, branch_total = units[unit]
        print(f"{unit:<10} {hit:>6}/{total:<5} {percent(hit, total):5.1f}% "
              f"{branch_hit:>6}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}%")
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    print(f"{'total':<10} {totals[0]:>6}/{totals[1]:<5} {line_percent:5.1f}% "
          f"{totals[2]:>6}/{totals[3]:<5} {branch_percent:5.1f}%")

    for rule in rules:
        print(f"excluded {rule['pattern']} lines {rule['low'] if rule['high'] != sys.maxsize else '*'}"
              f"{'-' + str(rule['high']) if rule['high'] not in (rule['low'], sys.maxsize) else ''}"
              f" ({rule['kind']}, {rule['used']} points): {rule['reason']}")
        if not rule["used"]:
            fail(f"the exclusion of {rule['pattern']} matches no point, so it must leave the table")

    os.makedirs(os.path.dirname(os.path.abspath(args.report)), exist_ok=True)
    largest = sorted(files.items(), key=lambda item: -(len(item[1][0]) + len(item[1][1])))
    with open(args.report, "w", encoding="utf-8") as handle:
        for name, (lines, missed_branches) in largest:
            handle.write(f"{name}: {len(lines)} lines, {len(missed_branches)} branches never reached\n")
            if lines:
                handle.write(f"  lines {ranges(lines)}\n")
            if missed_branches:
                handle.write(f"  branches {' '.join(missed_branches)}\n")
    print(f"largest uncovered areas (all of them in {args.report}):")
    for name, (lines, missed_branches) in largest[:10]:
        print(f"  {name}: {len(lines)} lines ({ranges(lines)[:60]}), {len(missed_branches)} branches")

    # COVER POINTS
    if not covers:
        fail("no cover point in the coverage data")
    missed = []
    for (name, line, label), count in sorted(covers.items()):
        place = f"{os.path.basename(name)}:{line}"
        print(f"cover {label}{'' if label == place else f' ({place})'}: {count}")
        if count == 0:
            missed.append(label)

    problems = []
    if line_percent < args.target:
        problems.append(f"lines at {line_percent:.1f}%, below {args.target:g}%")
    if branch_percent < args.target:
        problems.append(f"branches at {branch_percent:.1f}%, below {args.target:g}%")
    if missed:
        problems.append(f"{len(missed)} cover points never hit ({', '.join(missed)})")
    if problems:
        fail("; ".join(problems))
    print(f"coverage: passed, lines {line_percent:.1f}%, branches {branch_percent:.1f}%, "
          f"{len(covers)} cover points hit")


if __name__ == "__main__":
    main()
