#!/usr/bin/env python3
# ============================================================================
# coverage.py : per-unit coverage table and cover point report
# ============================================================================
# Usage: coverage.py MERGED.dat DATA_DIR EXCLUSIONS HOLES OUT_DIR TEST...

import fnmatch
import glob
import os
import re
import sys
from collections import defaultdict

TARGET = 90.0
COVER_LABEL = re.compile(r"^\s*(c_\w+)\s*:\s*$")
COVER_START = re.compile(r"^\s*cover\s+property\b")


class ParseError(Exception):
    pass


# ----------------------------------------------------------------------------
# Data files
# ----------------------------------------------------------------------------
def read_points(path):
    """Return (fields, count) for every point of a Verilator coverage file."""
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, text in enumerate(data, 1):
            if not text.startswith("C '"):
                continue
            try:
                key, count = text[3:].rstrip("\n").rsplit("' ", 1)
                fields = {}
                for item in key.split("\x01")[1:]:
                    name, _, value = item.partition("\x02")
                    fields[name] = value
                points.append((fields, int(count)))
                int(fields.get("l", "0"))
            except ValueError as err:
                raise ParseError(f"{path}:{number}: {err}") from err
    return points


def point_lines(fields):
    """Source lines of a point, from its S field (for example 12-14,17)."""
    lines = []
    for part in fields.get("S", fields.get("l", "")).split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.extend(range(int(first), int(last) + 1))
        elif part:
            lines.append(int(part))
    return lines


def relative(path):
    """Path of a source file from the project root."""
    path = os.path.normpath(path)
    if os.path.isabs(path):
        path = os.path.relpath(path)
    return path


# ----------------------------------------------------------------------------
# Exclusions
# ----------------------------------------------------------------------------
def read_exclusions(path):
    rules = []
    errors = []
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 2)
            if len(parts) < 3 or not parts[2].strip():
                errors.append(f"{path}:{number}: exclusion without a reason")
                continue
            rules.append({"glob": parts[0], "sel": parts[1], "reason": parts[2], "used": 0,
                          "where": f"{path}:{number}"})
    return rules, errors


def read_holes(path):
    """Cover points allowed to stay unhit, each with its written reason."""
    holes = {}
    errors = []
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 1)
            if len(parts) < 2 or not parts[1].strip():
                errors.append(f"{path}:{number}: hole without a reason")
                continue
            holes[parts[0]] = {"reason": parts[1], "where": f"{path}:{number}"}
    return holes, errors


source_cache = {}


def source_text(path):
    if path not in source_cache:
        try:
            with open(path, encoding="utf-8", errors="replace") as src:
                source_cache[path] = src.read().split("\n")
        except OSError:
            source_cache[path] = []
    return source_cache[path]


def source_line(path, line):
    text = source_text(path)
    return text[line - 1] if 0 < line <= len(text) else ""


def excluded(rules, path, line):
    for rule in rules:
        if not fnmatch.fnmatch(path, rule["glob"]):
            continue
        sel = rule["sel"]
        if sel == "all":
            hit = True
        elif sel.startswith("re:"):
            hit = re.search(sel[3:], source_line(path, line)) is not None
        elif "-" in sel:
            first, last = sel.split("-")
            hit = int(first) <= line <= int(last)
        else:
            hit = line == int(sel)
        if hit:
            rule["used"] += 1
            return True
    return False


# ----------------------------------------------------------------------------
# Units
# ----------------------------------------------------------------------------
def unit_of(path):
    parts = path.split("/")
    if parts[0] != "rtl":
        return None
    return parts[1] if len(parts) > 2 else "top"


def percent(hit, found):
    return 100.0 * hit / found if found else 100.0


def unit_table(merged_points, rules):
    """Lines and branches per unit. A line is every line that a line or
    branch point spans, hit when any point spanning it was hit, in any
    instance or parameter set."""
    line_hits = defaultdict(int)
    branch_hits = defaultdict(int)
    for fields, count in merged_points:
        path = relative(fields.get("f", ""))
        if unit_of(path) is None:
            continue
        kind = fields.get("t")
        if kind in ("line", "branch"):
            for line in point_lines(fields):
                line_hits[(path, line)] += count
        if kind == "branch":
            key = (path, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
            branch_hits[key] += count

    units = defaultdict(lambda: {"lf": 0, "lh": 0, "bf": 0, "bh": 0, "ex": 0})
    missed = []
    for (path, line), count in sorted(line_hits.items()):
        unit = units[unit_of(path)]
        if excluded(rules, path, line):
            unit["ex"] += 1
            continue
        unit["lf"] += 1
        if count:
            unit["lh"] += 1
        else:
            missed.append(f"{path}:{line} line")
    for (path, line, col, arm), count in sorted(branch_hits.items()):
        unit = units[unit_of(path)]
        if excluded(rules, path, line):
            unit["ex"] += 1
            continue
        unit["bf"] += 1
        if count:
            unit["bh"] += 1
        else:
            missed.append(f"{path}:{line}:{col} branch {arm}")

    table = ["Unit     Lines hit / total      %   Branches hit / total      %  Excluded  "
             f"At {TARGET:.0f}%",
             "-------  -----------------  -----  --------------------  -----  --------  -----"]
    below = []
    total = {"lf": 0, "lh": 0, "bf": 0, "bh": 0, "ex": 0}
    for name in sorted(units):
        unit = units[name]
        for key in total:
            total[key] += unit[key]
        line_pct = percent(unit["lh"], unit["lf"])
        branch_pct = percent(unit["bh"], unit["bf"])
        ok = line_pct >= TARGET and branch_pct >= TARGET
        if not ok:
            below.append(f"unit {name}: lines {line_pct:.1f}%, branches {branch_pct:.1f}%")
        table.append(f"{name:<7}  {unit['lh']:>7} / {unit['lf']:<7}  {line_pct:5.1f}  "
                     f"{unit['bh']:>8} / {unit['bf']:<9}  {branch_pct:5.1f}  {unit['ex']:>8}  "
                     f"{'yes' if ok else 'no':>5}")
    table.append(f"{'all':<7}  {total['lh']:>7} / {total['lf']:<7}  "
                 f"{percent(total['lh'], total['lf']):5.1f}  {total['bh']:>8} / {total['bf']:<9}  "
                 f"{percent(total['bh'], total['bf']):5.1f}  {total['ex']:>8}")
    for rule in rules:
        if rule["used"] == 0:
            table.append(f"note: exclusion {rule['where']} matched no point")
    return table, below, missed


# ----------------------------------------------------------------------------
# Cover points
# ----------------------------------------------------------------------------
def declared_covers():
    """Every labelled cover property of the bound checkers, as (file, label)."""
    covers = []
    for path in sorted(glob.glob("rtl/**/*_chk.sv", recursive=True)):
        text = source_text(path)
        for index, line in enumerate(text):
            match = COVER_LABEL.match(line)
            if not match:
                continue
            following = next((t for t in text[index + 1:] if t.strip()), "")
            if COVER_START.match(following):
                covers.append((path, match.group(1)))
    return covers


def cover_label(fields):
    """The label of a user point: the last name of its hierarchy or comment."""
    for key in ("o", "h"):
        match = re.search(r"(c_\w+)\s*$", fields.get(key, ""))
        if match:
            return match.group(1)
    return None


def cover_table(data_dir, tests, failures):
    declared = declared_covers()
    if not declared:
        failures.append("no cover property found in rtl/*/*_chk.sv")
    hits = {key: 0 for key in declared}
    hit_by = defaultdict(list)
    measured = set()
    for test in tests:
        path = os.path.join(data_dir, f"test-{test}.dat")
        if not os.path.exists(path):
            failures.append(f"no coverage data from {test} ({path})")
            continue
        counts = defaultdict(int)
        for fields, count in read_points(path):
            if fields.get("t") != "user":
                continue
            path = relative(fields.get("f", ""))
            if unit_of(path) is None:
                continue
            key = (path, cover_label(fields))
            if key not in hits:
                failures.append(f"{path}: user point {key[0]}:{fields.get('l')} "
                                f"'{fields.get('o', '')}' matches no cover property")
                continue
            counts[key] += count
        for key, count in counts.items():
            measured.add(key)
            hits[key] += count
            if count:
                hit_by[key].append(test)

    table = ["Checker                   Cover point                  Hits  Tests  First tests that hit it",
             "------------------------  ---------------------------  ----  -----  -----------------------"]
    holes = []
    for key in declared:
        path, label = key
        if key not in measured:
            shown = "HOLE, in no test build"
            holes.append(f"{label} ({path}), in no test build")
        elif not hit_by[key]:
            shown = "HOLE"
            holes.append(f"{label} ({path})")
        else:
            shown = " ".join(hit_by[key][:3])
        checker = os.path.basename(path).removesuffix(".sv")
        table.append(f"{checker:<24}  {label:<27}  {hits[key]:>4}  {len(hit_by[key]):>5}  {shown}")
    hit = sum(1 for key in declared if hit_by[key])
    summary = f"cover points: {hit} of {len(declared)} hit, {len(holes)} holes"
    return table, holes, summary


def check_holes(declared_holes, listed, failures):
    """Fail on a hole without a written reason, and on a listed label that
    names no cover property. A listed point that was hit is only noted."""
    notes = []
    labels = {label for _, label in declared_covers()}
    hole_labels = set()
    for item in declared_holes:
        label = item.split()[0]
        hole_labels.add(label)
        if label not in listed:
            failures.append(f"cover point {item} not hit, and no reason in the hole list")
    for label, entry in sorted(listed.items()):
        if label not in labels:
            failures.append(f"{entry['where']}: {label} names no cover property")
        elif label not in hole_labels:
            notes.append(f"note: {entry['where']}: {label} was hit, so its line can go")
    return notes


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def main():
    if len(sys.argv) < 7:
        print("usage: coverage.py MERGED.dat DATA_DIR EXCLUSIONS HOLES OUT_DIR TEST...",
              file=sys.stderr)
        return 2
    merged, data_dir, excl_path, holes_path, out_dir = sys.argv[1:6]
    tests = sys.argv[6:]
    failures = []

    rules, errors = read_exclusions(excl_path)
    failures.extend(errors)
    try:
        listed, errors = read_holes(holes_path)
    except OSError as err:
        print(f"COVERAGE FAILED: cannot read the hole list: {err}")
        return 1
    failures.extend(errors)
    try:
        merged_points = read_points(merged)
        units, below, missed = unit_table(merged_points, rules)
        covers, holes, summary = cover_table(data_dir, tests, failures)
    except (OSError, ParseError, KeyError) as err:
        print(f"COVERAGE FAILED: cannot read the coverage data: {err}")
        return 1
    if not any(fields.get("t") in ("line", "branch") for fields, _ in merged_points):
        failures.append(f"{merged} holds no line or branch point")

    # A run of part of the tests reports the targets without failing on them
    partial = os.environ.get("COV_PARTIAL", "") not in ("", "0")
    target_failures = []
    notes = check_holes(holes, listed, target_failures)
    target_failures.extend(f"below {TARGET:.0f}%: {item}" for item in below)
    if partial:
        notes += [f"note: part of the tests only: {item}" for item in target_failures]
    else:
        failures.extend(target_failures)

    lines = units + [""] + covers + ["", summary]
    lines += [f"hole: {item}" + (f", reason: {listed[item.split()[0]]['reason']}"
                                 if item.split()[0] in listed else "") for item in holes]
    lines += notes

    os.makedirs(out_dir, exist_ok=True)
    with open(os.path.join(out_dir, "units.txt"), "w", encoding="utf-8") as out:
        out.write("\n".join(units) + "\n")
    with open(os.path.join(out_dir, "covers.txt"), "w", encoding="utf-8") as out:
        out.write("\n".join(covers) + "\n")
    with open(os.path.join(out_dir, "holes.txt"), "w", encoding="utf-8") as out:
        out.write("".join(f"{item}\n" for item in holes))
    with open(os.path.join(out_dir, "missed.txt"), "w", encoding="utf-8") as out:
        out.write("".join(f"{item}\n" for item in missed))

    print("\n".join(lines))
    print()
    for item in failures:
        print(f"COVERAGE FAILED: {item}")
    if failures:
        return 1
    print("COVERAGE REPORT WRITTEN")
    return 0


if __name__ == "__main__":
    sys.exit(main())
