#!/usr/bin/env python3
"""Line and branch figures of each block's shipped RTL and the checkers' cover
points, from coverage data merged by verilator_coverage."""

import argparse
import glob
import os
import re
import sys

COUNTED_TYPES = ("line", "branch")

# Each block's shipped RTL and its checkers, which are not counted
BLOCKS = (
    ("TLB", "rtl/*.sv", "rtl/checkers/*.sv"),
    ("controller", "rtl/persist/*.sv", "rtl/persist/checkers/*.sv"),
)


class ReportError(Exception):
    pass


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="strict") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                raise ReportError(f"{path}:{number}: unreadable record")
            fields = {}
            for pair in match.group(1).split("\x01")[1:]:
                key, separator, value = pair.partition("\x02")
                if not separator:
                    raise ReportError(f"{path}:{number}: unreadable field {pair!r}")
                fields[key] = value
            for key in ("f", "l", "t", "h"):
                if key not in fields:
                    raise ReportError(f"{path}:{number}: record without field {key}")
            if not fields["l"].isdigit():
                raise ReportError(f"{path}:{number}: line {fields['l']!r} is not a number")
            fields["f"] = os.path.normpath(fields["f"])
            points.append((fields, int(match.group(2))))
    if not points:
        raise ReportError(f"{path}: no coverage records")
    return points


def read_exclusions(path):
    exclusions = []
    with open(path, encoding="utf-8") as listing:
        for number, text in enumerate(listing, 1):
            text = text.split("#", 1)[0].strip()
            if not text:
                continue
            words = text.split(None, 2)
            if len(words) < 3:
                raise ReportError(f"{path}:{number}: expected FILE LINE[-LINE][:POINT] REASON")
            match = re.fullmatch(r"(\d+)(?:-(\d+))?(?::(\w+))?", words[1])
            if not match:
                raise ReportError(f"{path}:{number}: {words[1]!r} is not LINE[-LINE][:POINT]")
            first = int(match.group(1))
            last = int(match.group(2) or first)
            if last < first:
                raise ReportError(f"{path}:{number}: range {words[1]} runs backwards")
            exclusions.append({
                "where": f"{path}:{number}",
                "file": os.path.normpath(words[0]),
                "first": first,
                "last": last,
                "point": match.group(3),
                "reason": words[2],
                "points": 0,
            })
    return exclusions


def expand_file_list(path, seen=None):
    seen = set() if seen is None else seen
    files = set()
    if path in seen:
        return files
    seen.add(path)
    with open(path, encoding="utf-8") as listing:
        for text in listing:
            text = text.split("//", 1)[0].strip()
            if not text:
                continue
            if text.startswith("-f "):
                files |= expand_file_list(text[3:].strip(), seen)
            elif not text.startswith(("-", "+")):
                files.add(os.path.normpath(text))
    return files


def cover_statements(paths):
    statements = []
    for path in paths:
        with open(path, encoding="utf-8") as source:
            text = source.read()
        for match in re.finditer(r"(?:(\w+)\s*:\s*)?(cover)\s+property\b", text):
            line = text.count("\n", 0, match.start(2)) + 1
            statements.append((os.path.normpath(path), match.group(1), line))
    return statements


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}% ({hit}/{total})" if total else "     - (0/0)"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--uncovered", required=True)
    parser.add_argument("--file-list", action="append", default=[])
    options = parser.parse_args()

    points = read_points(options.data)
    exclusions = read_exclusions(options.exclusions)
    blocks = []
    for name, pattern, _ in BLOCKS:
        files = sorted(os.path.normpath(path) for path in glob.glob(pattern))
        if not files:
            raise ReportError(f"no {pattern} files")
        blocks.append((name, files))
    shipped = [path for _, files in blocks for path in files]
    built = set()
    for listing in options.file_list:
        built |= expand_file_list(listing)

    # Line and branch points of the shipped RTL, one per source position
    merged = {}
    for fields, count in points:
        if fields["t"] not in COUNTED_TYPES or fields["f"] not in shipped:
            continue
        key = (fields["f"], fields["t"], int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
        merged[key] = merged.get(key, 0) + count

    problems = []
    for exclusion in exclusions:
        if exclusion["file"] not in shipped:
            problems.append(f"{exclusion['where']}: {exclusion['file']} is not shipped RTL")
    figures = {path: {kind: [0, 0] for kind in COUNTED_TYPES} for path in shipped}
    uncovered = {path: [] for path in shipped}
    excluded = {kind: 0 for kind in COUNTED_TYPES}
    for (path, kind, line, column, what), count in sorted(merged.items()):
        matches = [entry for entry in exclusions
                   if entry["file"] == path and entry["first"] <= line <= entry["last"]
                   and entry["point"] in (None, what)]
        if matches:
            for entry in matches:
                entry["points"] += 1
            excluded[kind] += 1
            if count:
                problems.append(f"{matches[0]['where']}: excluded {kind} point {path}:{line} "
                                f"({what}) was hit {count} times")
            continue
        figures[path][kind][1] += 1
        if count:
            figures[path][kind][0] += 1
        else:
            uncovered[path].append(f"{path}:{line}  {kind} {what}")
    for entry in exclusions:
        if entry["points"] == 0:
            problems.append(f"{entry['where']}: no line or branch point in "
                            f"{entry['file']} {entry['first']}-{entry['last']}")

    # Per-file table and total of each block
    width = max(len(path) for path in shipped) + 2
    low = []
    for name, files in blocks:
        print(f"{'File':<{width}}{'Lines':<22}Branches")
        totals = {kind: [0, 0] for kind in COUNTED_TYPES}
        for path in files:
            line_hit, line_total = figures[path]["line"]
            branch_hit, branch_total = figures[path]["branch"]
            for kind in COUNTED_TYPES:
                totals[kind][0] += figures[path][kind][0]
                totals[kind][1] += figures[path][kind][1]
            if path not in built:
                note = "  not built by any testbench"
                problems.append(f"{path} is not in any testbench's file list")
            elif line_total + branch_total == 0:
                note = "  no points"
            else:
                note = ""
            print(f"{path:<{width}}{percent(line_hit, line_total):<22}"
                  f"{percent(branch_hit, branch_total)}{note}")
        label = f"Total {name}"
        print(f"{label:<{width}}{percent(*totals['line']):<22}{percent(*totals['branch'])}")
        print()
        low += [(name, kind) for kind in COUNTED_TYPES
                if totals[kind][1] == 0 or 100.0 * totals[kind][0] / totals[kind][1] < options.target]
    print(f"Excluded: {excluded['line']} line and {excluded['branch']} branch points "
          f"under {len(exclusions)} entries of {options.exclusions}")

    with open(options.uncovered, "w", encoding="utf-8") as listing:
        for path in shipped:
            for entry in uncovered[path]:
                listing.write(entry + "\n")
    print(f"Uncovered points: {options.uncovered}")

    # Cover points of the checkers
    checkers = sorted(os.path.normpath(path) for _, _, pattern in BLOCKS for path in glob.glob(pattern))
    covers = {}
    for fields, count in points:
        if fields["t"] != "user" or fields["f"] not in checkers:
            continue
        key = (fields["f"], int(fields["l"]), fields.get("o", ""))
        covers[key] = covers.get(key, 0) + count
    print()
    print("Cover points")
    seen_statements = {(path, line) for path, line, _ in covers}
    for path, label, line in cover_statements(checkers):
        if (path, line) not in seen_statements:
            covers[(path, line, label or "(unnamed)")] = None
    hit = sum(1 for count in covers.values() if count)
    for (path, line, name), count in sorted(covers.items()):
        module = os.path.splitext(os.path.basename(path))[0]
        state = "not built" if count is None else ("hit" if count else "NOT HIT")
        print(f"  {state:<9} {module}.{name} ({path}:{line}) {count or 0}")
    print(f"{hit} of {len(covers)} cover points hit")

    print()
    for problem in problems:
        print(f"ERROR {problem}")
    for name, kind in low:
        print(f"FAIL coverage: {name} {kind} figure below the {options.target:g}% target")
    if problems or low:
        return 1
    print(f"PASS coverage: lines and branches of each block at or above {options.target:g}%")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ReportError, OSError, UnicodeDecodeError) as error:
        print(f"FAIL coverage: {error}")
        sys.exit(1)
