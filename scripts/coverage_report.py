#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : line and branch figures per unit
# =============================================================================

import argparse
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent


def read_exclusions(path):
    """Patterns as (file glob, first line, last line, reason)."""
    rules = []
    for text in Path(path).read_text().splitlines():
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        target, _, reason = text.partition(" ")
        if not reason.strip():
            sys.exit(f"coverage: exclusion without a reason: {text}")
        pattern, _, lines = target.partition(":")
        first, _, last = lines.partition("-")
        rules.append((pattern, int(first or 0), int(last or first or 1 << 30), reason.strip()))
    return rules


def assertion_lines(path):
    """Lines inside `ifndef SYNTHESIS blocks, which hold only checks."""
    guarded = set()
    depth = 0
    inside = False
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        stripped = text.strip()
        if not inside and re.match(r"`ifndef\s+SYNTHESIS", stripped):
            inside = True
            depth = 1
        elif inside and re.match(r"`if(n?def)?\b", stripped):
            depth += 1
        elif inside and stripped.startswith("`endif"):
            depth -= 1
            if depth == 0:
                inside = False
                guarded.add(number)
        if inside:
            guarded.add(number)
    return guarded


def read_info(path):
    """Hit counts per file: {line: hits} and {(line, block, branch): hits}."""
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    current = None
    for text in Path(path).read_text().splitlines():
        if text.startswith("SF:"):
            current = Path(text[3:]).resolve()
        elif text.startswith("DA:") and current:
            number, hits = text[3:].split(",")[:2]
            lines[current][int(number)] = max(lines[current].get(int(number), 0), int(hits))
        elif text.startswith("BRDA:") and current:
            number, block, branch, hits = text[5:].split(",")
            key = (int(number), block, branch)
            count = 0 if hits == "-" else int(hits)
            branches[current][key] = max(branches[current].get(key, 0), count)
    return lines, branches


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description="Coverage figures per unit")
    parser.add_argument("--info", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--out", required=True)
    arguments = parser.parse_args()

    rules = read_exclusions(arguments.exclude)
    lines, branches = read_info(arguments.info)
    units = defaultdict(lambda: [0, 0, 0, 0])
    excluded = defaultdict(int)

    for path in sorted(set(lines) | set(branches)):
        try:
            relative = path.relative_to(ROOT).as_posix()
        except ValueError:
            continue
        if not relative.startswith("rtl/"):
            continue
        guarded = assertion_lines(path)

        def skip(number):
            if number in guarded:
                excluded["assertion blocks"] += 1
                return True
            for pattern, first, last, reason in rules:
                if fnmatch.fnmatch(relative, pattern) and first <= number <= last:
                    excluded[reason] += 1
                    return True
            return False

        unit = relative.split("/")[1]
        if unit == "common":
            unit = "common/" + path.stem
        figures = units[unit]
        for number, hits in lines[path].items():
            if not skip(number):
                figures[0] += hits > 0
                figures[1] += 1
        for (number, _, _), hits in branches[path].items():
            if not skip(number):
                figures[2] += hits > 0
                figures[3] += 1

    covered = {path.relative_to(ROOT).as_posix() for path in set(lines) | set(branches)
               if path.is_relative_to(ROOT)}
    # A file of instances and continuous assignments has no points at all.
    missing = sorted(path.relative_to(ROOT).as_posix() for path in (ROOT / "rtl").glob("*/*.sv")
                     if not path.stem.endswith("_pkg")
                     and path.relative_to(ROOT).as_posix() not in covered
                     and re.search(r"\balways", path.read_text()))

    total = [sum(figures[index] for figures in units.values()) for index in range(4)]
    rows = [("Unit", "Lines", "Line %", "Branches", "Branch %")]
    for unit, (line_hit, line_all, branch_hit, branch_all) in sorted(units.items()):
        rows.append((unit, f"{line_hit}/{line_all}", f"{percent(line_hit, line_all):.1f}",
                     f"{branch_hit}/{branch_all}", f"{percent(branch_hit, branch_all):.1f}"))
    rows.append(("total", f"{total[0]}/{total[1]}", f"{percent(total[0], total[1]):.1f}",
                 f"{total[2]}/{total[3]}", f"{percent(total[2], total[3]):.1f}"))
    widths = [max(len(row[column]) for row in rows) for column in range(5)]
    report = ["  ".join(cell.ljust(width) for cell, width in zip(row, widths)) for row in rows]
    report.append("")
    report.append("Files without data, not in the figures:")
    report.extend(f"  {path}" for path in missing or ["none"])
    report.append("")
    report.append("Points left out:")
    for reason, count in sorted(excluded.items()):
        report.append(f"  {count:6d}  {reason}")
    line_ok = percent(total[0], total[1]) >= arguments.target
    branch_ok = percent(total[2], total[3]) >= arguments.target
    report.append(f"Target {arguments.target:.0f}%: lines {'met' if line_ok else 'not met'}, "
                  f"branches {'met' if branch_ok else 'not met'}")

    Path(arguments.out).write_text("\n".join(report) + "\n")
    print("\n".join(report))
    return 0 if line_ok and branch_ok and not missing else 1


if __name__ == "__main__":
    sys.exit(main())
