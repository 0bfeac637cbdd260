#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : merged line, branch and cover figures per unit
# =============================================================================

import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
PASSED = ("PASS", "XPASS")
RULE = re.compile(r'^(\S+?)(?::(\d+)(?:-(\d+))?|:"([^"]*)"(?:\.\."([^"]*)")?)?\s+(\S.*)$')

# =============================================================================
# Exclusions
# =============================================================================


class Rule:
    """Points of one file glob, by line range or by the lines from one text
    to the next line holding another, with the reason they are left out."""

    def __init__(self, text):
        match = RULE.match(text)
        if not match:
            sys.exit(f"coverage: exclusion not understood: {text}")
        self.text = text
        self.pattern, first, last, self.start, self.stop, self.reason = match.groups()
        self.first = int(first) if first else None
        self.last = int(last) if last else self.first
        self.used = 0

    def lines(self, path):
        if self.start is None:
            if self.first is None:
                return None
            return range(self.first, self.last + 1)
        text = path.read_text().splitlines()
        found = set()
        for index, line in enumerate(text):
            if self.start in line:
                end = index
                if self.stop:
                    end = next((later for later in range(index, len(text))
                                if self.stop in text[later]), index)
                found.update(range(index + 1, end + 2))
        return found

    def matches(self, relative, path):
        if not fnmatch.fnmatch(relative, self.pattern):
            return set()
        lines = self.lines(path)
        return lines if lines is not None else True


def read_exclusions(path):
    rules = []
    for text in Path(path).read_text().splitlines():
        text = text.strip()
        if text and not text.startswith("#"):
            rules.append(Rule(text))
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

# =============================================================================
# Coverage data
# =============================================================================


def read_points(path):
    """Points of the merged data as (fields, hits), one per point and instance."""
    for text in Path(path).read_text(errors="replace").splitlines():
        if not text.startswith("C '"):
            continue
        key, _, count = text[3:].rpartition("' ")
        fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
        yield fields, int(count)


def read_info(info, merged):
    """Hit counts per file: {line: hits} from the line records of the info file,
    and {(line, column, arm): hits} from the branch points of the merged data.

    The info file lists every point of a line that has more than one as a
    branch, which happens to plain lines once two models or instances hold the
    same module, so the arms are read from the data itself and each arm is
    merged over its instances."""
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    current = None
    for text in Path(info).read_text().splitlines():
        if text.startswith("SF:"):
            current = (ROOT / text[3:]).resolve()
        elif text.startswith("DA:") and current:
            number, hits = text[3:].split(",")[:2]
            lines[current][int(number)] = max(lines[current].get(int(number), 0), int(hits))
    for fields, hits in read_points(merged):
        if fields.get("t") != "branch":
            continue
        path = (ROOT / fields.get("f", "?")).resolve()
        key = (int(fields.get("l", 0)), fields.get("n", "?"), fields.get("o", "?"))
        branches[path][key] = max(branches[path].get(key, 0), hits)
    return lines, branches


def read_cover_points(path):
    """Cover properties of the design as {(file, line, name): hits}."""
    points = defaultdict(int)
    for fields, hits in read_points(path):
        if fields.get("t") != "user":
            continue
        point = (fields.get("f", "?"), int(fields.get("l", 0)), fields.get("o", "?"))
        points[point] += hits
    return points


def test_runs(test_root, tests):
    """Each test's Verilator outcome: (data file or None, note)."""
    runs = {}
    for test in tests:
        folder = test_root / test
        definition = folder / "test.def"
        if definition.is_file() and re.search(r"^RUNS='(?!.*verilator)", definition.read_text(),
                                              re.MULTILINE):
            runs[test] = (None, "simulator only")
            continue
        result = folder / "verilator.result"
        outcome = result.read_text().split()[0] if result.is_file() else "none"
        data = folder / "coverage.dat"
        if outcome in PASSED and data.is_file():
            runs[test] = (data, "passed")
        elif outcome in PASSED:
            runs[test] = (None, "passed without data, built without coverage")
        else:
            runs[test] = (None, f"Verilator run {outcome}")
    return runs


def plan_points(path):
    """Rows of the test plan's table as (cover point, patterns, observed by)."""
    rows = []
    inside = False
    cells = []
    for text in Path(path).read_text().splitlines():
        if text.strip() == "Test plan":
            inside = True
            continue
        if not inside:
            continue
        if text and not text.startswith(" ") and cells:
            break
        cell = re.match(r"^   (\*| ) - (.*)$", text)
        if cell:
            if cell.group(1) == "*":
                cells.append([])
            cells[-1].append(cell.group(2).strip())
        elif text.startswith("       ") and cells:
            cells[-1][-1] += " " + text.strip()
    for row in cells[1:]:
        if len(row) == 3:
            rows.append((row[0], re.findall(r"``([a-z0-9_*]+)``", row[1]), row[2]))
    return rows


def plan_report(path, test_root, registered, measured):
    """Each cover point of the test plan as reached or not by a passing run of
    its named tests, in the runs under the test root. A point counts as reached
    only where a run passed, and fails where named tests of this set ran and
    none passed."""
    report = ["Cover points of the test plan:"]
    failures = []
    for point, patterns, _ in plan_points(path):
        named = sorted({test for pattern in patterns for test in registered
                        if fnmatch.fnmatch(test, pattern)})
        passed, ran = [], []
        for test in named:
            for kind in ("verilator", "sim"):
                result = test_root / test / f"{kind}.result"
                if result.is_file():
                    ran.append(test)
                    if result.read_text().split()[0] in PASSED:
                        passed.append(f"{test} [{kind}]")
        in_set = [test for test in named if test in measured]
        if passed:
            state = f"reached, passing runs {len(passed)} ({', '.join(passed[:4])}" \
                    + (", ...)" if len(passed) > 4 else ")")
        elif not named:
            state = "not reached, no registered test matches " + " ".join(patterns)
            failures.append(f"test plan: {point}: no registered test")
        elif not ran:
            state = "not reached, no named test ran: " + " ".join(named)
            if in_set:
                failures.append(f"test plan: {point}: no run of {' '.join(in_set)}")
        else:
            state = "not reached, no named run passed: " + " ".join(sorted(set(ran)))
            failures.append(f"test plan: {point}: no passing run")
        report.append(f"  {point}: {state}")
    if len(report) == 1:
        failures.append(f"test plan: no cover point found in {path}")
    report.append("")
    return report, failures


def known_failures(path):
    listed = set()
    if path and Path(path).is_file():
        for text in Path(path).read_text().splitlines():
            words = text.split()
            if len(words) >= 3 and not text.lstrip().startswith("#") \
                    and words[1] in ("verilator", "both"):
                listed.add(words[0])
    return listed

# =============================================================================
# Figures
# =============================================================================


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def unit_of(relative):
    parts = relative.split("/")
    return "common/" + Path(parts[-1]).stem if parts[1] == "common" else parts[1]


def figures(lines, branches, rules):
    units = defaultdict(lambda: [0, 0, 0, 0])
    left_out = defaultdict(int)
    for path in sorted(set(lines) | set(branches)):
        try:
            relative = path.relative_to(ROOT).as_posix()
        except ValueError:
            continue
        if not relative.startswith("rtl/"):
            continue
        guarded = assertion_lines(path)
        matched = [(rule, rule.matches(relative, path)) for rule in rules]

        def skip(number):
            if number in guarded:
                left_out["assertion blocks"] += 1
                return True
            for rule, lines_hit in matched:
                if lines_hit is True or number in lines_hit:
                    rule.used += 1
                    left_out[rule.reason] += 1
                    return True
            return False

        counts = units[unit_of(relative)]
        for number, hits in lines[path].items():
            if not skip(number):
                counts[0] += hits > 0
                counts[1] += 1
        for (number, _, _), hits in branches[path].items():
            if not skip(number):
                counts[2] += hits > 0
                counts[3] += 1
    return units, left_out


def design_files():
    return sorted(path for path in (ROOT / "rtl").glob("*/*.sv")
                  if not path.stem.endswith("_pkg") and re.search(r"\balways", path.read_text()))


def cover_files():
    return sorted(path.relative_to(ROOT).as_posix() for path in (ROOT / "rtl").glob("*/*.sv")
                  if re.search(r"\bcover\s+property\b", path.read_text()))


def table(units):
    total = [sum(counts[index] for counts in units.values()) for index in range(4)]
    rows = [("Unit", "Lines", "Line %", "Branches", "Branch %")]
    for unit, (line_hit, line_all, branch_hit, branch_all) in sorted(units.items()):
        rows.append((unit, f"{line_hit}/{line_all}", f"{percent(line_hit, line_all):.1f}",
                     f"{branch_hit}/{branch_all}", f"{percent(branch_hit, branch_all):.1f}"))
    rows.append(("total", f"{total[0]}/{total[1]}", f"{percent(total[0], total[1]):.1f}",
                 f"{total[2]}/{total[3]}", f"{percent(total[2], total[3]):.1f}"))
    widths = [max(len(row[column]) for row in rows) for column in range(5)]
    return ["  ".join(cell.ljust(width) for cell, width in zip(row, widths)) for row in rows]


def merge(tool, data, folder):
    folder.mkdir(parents=True, exist_ok=True)
    merged = folder / "merged.dat"
    info = folder / "merged.info"
    subprocess.run([tool, "-write", str(merged)] + [str(path) for path in data], check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run([tool, "-write-info", str(info), str(merged)], check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run([tool, "--annotate", str(folder / "annotated"), str(merged)], check=True,
                   stdout=subprocess.DEVNULL)
    return merged, info


def build_report(name, runs, tool, folder, rules, target, every_unit, unreached):
    """Report lines, failures and cover points of one build."""
    data = [runs[test][0] for test in runs if runs[test][0]]
    report = [f"Build {name}: {len(data)} Verilator runs with data"]
    if not data:
        return report + ["  no data", ""], [f"{name}: no coverage data"], {}
    merged, info = merge(tool, data, folder)
    lines, branches = read_info(info, merged)
    units, left_out = figures(lines, branches, rules)
    report += table(units)
    failures = []
    for unit, (line_hit, line_all, branch_hit, branch_all) in sorted(units.items()):
        low = [kind for kind, hit, total in (("lines", line_hit, line_all),
                                             ("branches", branch_hit, branch_all))
               if percent(hit, total) < target]
        if low:
            failures.append(f"{name}: {unit} below {target:.0f}% in {' and '.join(low)}")
    measured = set(lines) | set(branches)
    missing = [path.relative_to(ROOT).as_posix() for path in design_files() if path not in measured]
    outside = [path for path in missing
               if any(fnmatch.fnmatch(path, pattern) for pattern in unreached)]
    missing = [path for path in missing if path not in outside]
    if every_unit:
        failures += [f"{name}: no data for {path}" for path in missing]
        report += ["", "Files without data:"] + [f"  {path}" for path in missing or ["none"]]
        if unreached:
            report += ["", "Files that this test set does not reach, not measured:"]
            report += [f"  {path}" for path in outside or ["none"]]
    else:
        silent = sorted({unit_of(path) for path in missing} - set(units))
        partial = [path for path in missing if unit_of(path) in units]
        failures += [f"{name}: no data for {path}" for path in partial]
        report += ["", "Units with no Verilator test at this size: " + (", ".join(silent) or "none")]
    report += ["", "Points left out:"]
    report += [f"  {count:6d}  {reason}" for reason, count in sorted(left_out.items())]
    report.append("")
    return report, failures, read_cover_points(merged)

# =============================================================================
# Main
# =============================================================================


def main():
    parser = argparse.ArgumentParser(description="Coverage figures per unit and build")
    parser.add_argument("--test-root", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--tests", required=True)
    parser.add_argument("--reduced", default="")
    parser.add_argument("--shared", default="")
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--known-failures")
    parser.add_argument("--tool", default="verilator_coverage")
    parser.add_argument("--builds", default="reduced full")
    parser.add_argument("--unreached", default="",
                        help="globs of design files that the test set is known not to reach")
    parser.add_argument("--plan", type=Path,
                        help="document whose Test plan table lists the cover points")
    parser.add_argument("--registered", default="", help="every registered test")
    arguments = parser.parse_args()

    tests = arguments.tests.split()
    reduced = set(arguments.reduced.split())
    shared = set(arguments.shared.split())
    builds = {
        "reduced": ([t for t in tests if t in reduced or t in shared], True),
        "full": ([t for t in tests if t not in reduced], False),
    }
    builds = {name: builds[name] for name in arguments.builds.split()}
    rules = read_exclusions(arguments.exclude)
    runs = test_runs(arguments.test_root,
                     sorted({test for members, _ in builds.values() for test in members}))
    listed = known_failures(arguments.known_failures)

    failures = []
    report = ["Runs left out:"]
    for test, (data, note) in sorted(runs.items()):
        if data is None:
            report.append(f"  {test}: {note}")
            if note.startswith("Verilator run") and test not in listed:
                failures.append(f"{test}: {note}, its data is missing")
            if note.startswith("passed without data"):
                failures.append(f"{test}: {note}")
    report.append("")

    covers = defaultdict(int)
    for name in ("reduced", "full"):
        if name not in builds:
            report += [f"Build {name}: not measured (COVERAGE_BUILDS)", ""]
            continue
        members, every_unit = builds[name]
        lines, more, points = build_report(name, {t: runs[t] for t in members},
                                           arguments.tool, arguments.out / name, rules,
                                           arguments.target, every_unit,
                                           arguments.unreached.split())
        report += lines
        failures += more
        for point, hits in points.items():
            covers[point] += hits

    design_covers = {point: hits for point, hits in covers.items() if point[0].startswith("rtl/")}
    report.append("Cover properties of the design, both builds:")
    for (file, line, name), hits in sorted(design_covers.items()):
        report.append(f"  {hits:10d}  {name} ({file}:{line})")
        if hits == 0:
            failures.append(f"cover property {name} ({file}:{line}) never reached")
    if not design_covers:
        report.append("  none found")
    # Every file that holds a cover property must bring it into the data,
    # unless the test set is known not to reach that file.
    unreached = arguments.unreached.split()
    for path in cover_files():
        if any(fnmatch.fnmatch(path, pattern) for pattern in unreached):
            report.append(f"  not measured, outside this test set: {path}")
        elif not any(point[0] == path for point in design_covers):
            failures.append(f"cover properties of {path} are not in the data")
    report.append("")

    if arguments.plan:
        lines, more = plan_report(arguments.plan, arguments.test_root,
                                  arguments.registered.split() or tests, set(tests))
        report += lines
        failures += more

    report.append("Exclusion rules:")
    for rule in rules:
        report.append(f"  {rule.used:6d}  {rule.text}")
        if rule.used == 0:
            failures.append(f"exclusion matches no point: {rule.text}")
    report.append("")
    report.append(f"Target {arguments.target:.0f}% per unit: "
                  + ("met" if not failures else f"not met, {len(failures)} problems"))
    report += [f"  {failure}" for failure in failures]

    arguments.out.mkdir(parents=True, exist_ok=True)
    (arguments.out / "summary.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
