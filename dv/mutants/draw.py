#!/usr/bin/env python3
import argparse
import os
import subprocess
import sys
import tempfile

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import mutate  # noqa: E402

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "test", "old", "new"]
SHARED_FOLDERS = {"pkg", "macros", "common"}


def read_table(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path, encoding="utf-8") as handle:
        header = handle.readline().rstrip("\n").split("\t")
        if header != COLUMNS:
            sys.exit(f"draw.py: {path} does not start with the header {' '.join(COLUMNS)}")
        for text in handle:
            if text.strip():
                rows.append(dict(zip(COLUMNS, text.rstrip("\n").split("\t"))))
    return rows


def list_files(root, unit):
    """Sources of a unit in the order of its file list."""
    folder = os.path.join(root, "rtl", unit)
    listing = os.path.join(folder, unit + ".f")
    if not os.path.exists(listing):
        return []
    files = []
    with open(listing, encoding="utf-8") as handle:
        for text in handle:
            text = text.strip()
            if text and not text.startswith(("#", "//", "-", "+")):
                files.append(os.path.normpath(os.path.join(folder, text)))
    return files


def shuffle(lines, count, seed):
    """Picks count lines with shuf, seeded where a seed is given."""
    command = ["shuf", "-n", str(count)]
    source = None
    if seed is not None:
        # shuf reads its randomness from a file, so a seed becomes a file of bytes.
        source = tempfile.NamedTemporaryFile(delete=False)
        state = seed & 0xFFFFFFFF
        data = bytearray()
        for _ in range(1 << 16):
            state = (state * 1103515245 + 12345) & 0xFFFFFFFF
            data.append(state >> 24)
        source.write(data)
        source.close()
        command.append("--random-source=" + source.name)
    try:
        result = subprocess.run(command, input="\n".join(lines) + "\n", text=True,
                                capture_output=True, check=True)
    finally:
        if source is not None:
            os.unlink(source.name)
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser(description="Draw mutant lines with shuf and add their rows to the table.")
    parser.add_argument("--root", required=True)
    parser.add_argument("--table", required=True)
    parser.add_argument("--units", default="", help="unit folders under rtl/, default all")
    parser.add_argument("--files", default="",
                        help="draw only from these sources, paths from the root, each in its unit's file list")
    parser.add_argument("--control", type=int, default=15, help="control rows wanted in all")
    parser.add_argument("--data", type=int, default=15, help="data path rows wanted in all")
    parser.add_argument("--seed", type=int)
    parser.add_argument("--tests", default="",
                        help="unit=target or file=target pairs, such as filter=test-filter; a file wins over its unit")
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    rows = read_table(args.table)
    tests = {"fetch": "test-fetch", "filter": "test-filter", "detect": "test-detect"}
    for pair in args.tests.split():
        unit, _, target = pair.partition("=")
        tests[unit] = target

    files = {os.path.normpath(name) for name in args.files.split()}
    if files:
        # Every named file must be a source of its unit, or the draw would silently skip it.
        listed = {os.path.relpath(path, root) for unit in {name.split(os.sep)[1] for name in files
                                                            if name.startswith("rtl" + os.sep)}
                  for path in list_files(root, unit)}
        missing = sorted(files - listed)
        if missing:
            sys.exit(f"draw.py: not in a unit's file list: {' '.join(missing)}")

    units = args.units.split() or sorted({name.split(os.sep)[1] for name in files}) or sorted(
        name for name in os.listdir(os.path.join(root, "rtl"))
        if os.path.isdir(os.path.join(root, "rtl", name)) and name not in SHARED_FOLDERS)

    # CANDIDATES
    # A line already in the table is not drawn again, whatever its operator.
    taken = {(row["file"], row["old"]) for row in rows}
    pools = {mutate.CONTROL: [], mutate.DATA: []}
    for unit in units:
        for path in list_files(root, unit):
            relative = os.path.relpath(path, root)
            if files and relative not in files:
                continue
            for number, text, kind in mutate.candidates(path):
                if (relative, text) not in taken:
                    pools[kind].append(f"{unit}\t{relative}\t{number}")

    wanted = {
        mutate.CONTROL: args.control - sum(row["class"] == mutate.CONTROL for row in rows),
        mutate.DATA: args.data - sum(row["class"] == mutate.DATA for row in rows),
    }

    # DRAW
    next_id = max((int(row["id"]) for row in rows), default=0) + 1
    added = []
    for kind in (mutate.CONTROL, mutate.DATA):
        if wanted[kind] <= 0:
            continue
        if len(pools[kind]) < wanted[kind]:
            sys.exit(f"draw.py: {wanted[kind]} {kind} lines wanted, {len(pools[kind])} available")
        for picked in shuffle(pools[kind], wanted[kind], args.seed):
            unit, relative, number = picked.split("\t")
            with open(os.path.join(root, relative), encoding="utf-8") as handle:
                text = handle.read().splitlines()[int(number) - 1].strip()
            fault = mutate.mutate(text, kind, next_id)
            if fault is None:
                sys.exit(f"draw.py: no operator applies to {relative}:{number}")
            operator, new = fault
            added.append({
                "id": str(next_id), "unit": unit, "file": relative, "line": number,
                "class": kind, "operator": operator,
                "test": tests.get(relative, tests.get(unit, "test-top")), "old": text, "new": new,
            })
            next_id += 1

    if not added:
        print("draw.py: the table already holds the rows wanted, nothing drawn")
        return

    # Rows are only ever added, so an existing table keeps every line it had.
    new_file = not os.path.exists(args.table)
    with open(args.table, "a", encoding="utf-8") as handle:
        if new_file:
            handle.write("\t".join(COLUMNS) + "\n")
        for row in added:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
    for row in added:
        print(f"{row['id']:>3} {row['class']:<7} {row['file']}:{row['line']} {row['operator']} -> {row['test']}")
    print(f"draw.py: {len(added)} rows added to {args.table}")


if __name__ == "__main__":
    main()
