#!/usr/bin/env python3

import argparse
import os
import re
import sys
from collections import defaultdict

RECORD = re.compile(r"^C '(.*)' (\d+)$")
KINDS = ("line", "branch")


def read_database(path, errors, points, covers):
    records = 0
    try:
        handle = open(path, encoding="utf-8", errors="replace")
    except OSError as error:
        errors.append(f"{path}: cannot read ({error.strerror})")
        return
    with handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = RECORD.match(text)
            if not match:
                errors.append(f"{path}:{number}: unparsed line")
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            count = int(match.group(2))
            records += 1
            kind = fields.get("t", "")
            module = fields.get("page", "").partition("/")[2].split("__")[0]
            if kind == "user":
                covers[(module, fields.get("o", ""))] += count
            elif kind == "covergroup":
                covers[(module, fields.get("h", "").partition(".")[2])] += count
            # one point per source position, whatever the instance or run
            elif kind in KINDS:
                key = (fields["f"], int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""))
                points[key] += count
            else:
                errors.append(f"{path}:{number}: unknown point type '{kind}'")
    if not records:
        errors.append(f"{path}: no coverage points")


def read_blocks(path):
    blocks = []
    entry = {}
    with open(path, encoding="utf-8") as handle:
        for text in handle:
            text = text.rstrip("\n")
            if text.startswith("#"):
                continue
            if not text.strip():
                if entry:
                    blocks.append(entry)
                entry = {}
                continue
            if text[0].isspace() and entry.get("_last"):
                entry[entry["_last"]] += " " + text.strip()
                continue
            key, _, value = text.partition(":")
            entry[key.strip()] = value.strip()
            entry["_last"] = key.strip()
    if entry:
        blocks.append(entry)
    return blocks


def find_line(lines, fragment):
    fragment = " ".join(fragment.split())
    return [n for n, text in enumerate(lines, 1) if fragment in " ".join(text.split())]


def apply_exclusions(points, path, errors):
    excluded = []
    for entry in read_blocks(path):
        name = entry.get("file", "")
        point = entry.get("point", "")
        reason = entry.get("reason", "")
        ends = [entry["line"]] * 2 if "line" in entry else [entry.get("from", ""), entry.get("to", "")]
        if not (name and all(ends) and point and reason):
            errors.append(f"exclusion without file, line or from and to, point and reason: {entry}")
            continue
        if not os.path.isfile(name):
            errors.append(f"exclusion of a missing file: {name}")
            continue
        with open(name, encoding="utf-8") as handle:
            lines = handle.readlines()
        start = 0
        if "after" in entry:
            anchor = find_line(lines, entry["after"])
            start = anchor[0] if len(anchor) == 1 else len(lines)
        found = [[n + start for n in find_line(lines[start:], text)] for text in ends]
        if start:
            found = [numbers[:1] for numbers in found]
        if any(len(numbers) != 1 for numbers in found) or found[0][0] > found[1][0]:
            errors.append(f"exclusion text not found once in {name}: {' / '.join(ends)}")
            continue
        first, last = found[0][0], found[1][0]
        hits = [k for k in points if k[0] == name and first <= k[1] <= last and point in (k[4], k[3], "all")]
        if not hits:
            errors.append(f"exclusion names no {point} point at {name}:{first}-{last}")
            continue
        counts = [points.pop(key) for key in hits]
        excluded.append((f"{name}:{first}" + (f"-{last}" if last > first else ""), point, len(counts),
                         sum(count > 0 for count in counts), reason))
    return excluded


def read_filelist(path, seen=None):
    seen = [] if seen is None else seen
    with open(path, encoding="utf-8") as handle:
        for text in handle:
            text = text.split("//")[0].strip()
            if not text or text.startswith("+"):
                continue
            if text.startswith("-f "):
                read_filelist(text[3:].strip(), seen)
            elif text not in seen:
                seen.append(text)
    return seen


def percent(hit, total):
    return f"{100.0 * hit / total:.1f}" if total else "-"


def row(label, counts):
    cells = [f"{counts[kind][0]:>6} /{counts[kind][1]:>6} {percent(*counts[kind]):>6}" for kind in KINDS]
    return f"{label:32} {cells[0]}   {cells[1]}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--min", type=float, required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--points", required=True)
    parser.add_argument("--filelist", required=True)
    parser.add_argument("databases", nargs="+")
    args = parser.parse_args()

    # every run's database is read, so one that is missing or damaged fails here
    errors = []
    points = defaultdict(int)
    covers = defaultdict(int)
    for path in args.databases:
        read_database(path, errors, points, covers)
    print(f"{len(args.databases)} databases read")
    points = {k: v for k, v in points.items() if k[0].startswith("rtl/")}
    excluded = apply_exclusions(points, args.exclude, errors)

    files = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    for name in read_filelist(args.filelist):
        files[name]
    for (name, _, _, kind, _), count in points.items():
        files[name][kind][1] += 1
        files[name][kind][0] += count > 0

    units = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    total = {"line": [0, 0], "branch": [0, 0]}
    print(f"{'':32} {'lines':>14} {'%':>6}   {'branches':>14} {'%':>6}")
    for name in sorted(files):
        unit = name.split("/")[1]
        for kind in KINDS:
            for i in (0, 1):
                units[unit][kind][i] += files[name][kind][i]
                total[kind][i] += files[name][kind][i]
        print(row(name, files[name]))
    print()
    for unit in sorted(units):
        print(row(f"rtl/{unit}", units[unit]))
    print(row("total", total))

    print(f"\nexcluded points: {sum(entry[2] for entry in excluded)}")
    for where, point, count, hit, reason in excluded:
        note = f", {hit} hit" if hit else ""
        print(f"  {where} {point} ({count} point{'s' if count > 1 else ''}{note}): {reason}")

    print("\ncover points")
    listed = []
    with open(args.points, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.split("#")[0].split()
            if len(text) == 2:
                listed.append(tuple(text))
            elif text:
                errors.append(f"{args.points}:{number}: not a checker and a cover property")
    failed = []
    for key in listed:
        if key not in covers:
            print(f"  {key[0] + '.' + key[1]:50} not in the database")
            failed.append(f"cover point {key[0]}.{key[1]} not in the database")
        else:
            print(f"  {key[0] + '.' + key[1]:50} {covers[key]:>10}")
            if covers[key] == 0:
                failed.append(f"cover point {key[0]}.{key[1]} never hit")
    for key in sorted(set(covers) - set(listed)):
        print(f"  {key[0] + '.' + key[1]:50} {covers[key]:>10} (not listed)")

    for kind, label in (("line", "lines"), ("branch", "branches")):
        hit, count = total[kind]
        if not count:
            failed.append(f"no {label} in the database")
        elif 100.0 * hit / count < args.min:
            failed.append(f"{label} at {percent(hit, count)}%, below {args.min:g}%")
    failed = errors + failed
    for text in failed:
        print(f"coverage: FAIL, {text}")
    if not failed:
        print(f"coverage: PASS, lines and branches at or above {args.min:g}%, every listed cover point hit")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
