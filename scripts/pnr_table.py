#!/usr/bin/env python3
# =============================================================================
# pnr_table.py : one table of the unit layouts' figures
# =============================================================================

import argparse
import re
import sys
from pathlib import Path

# =============================================================================
# Stage figures
# =============================================================================

STAGE_TIME = re.compile(
    r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB"
)

COLUMNS = [
    ("module", "design", "{}"),
    ("stage", "stage", "{}"),
    ("setup WC", "setup_wns_WC", "{:.1f}"),
    ("TNS WC", "setup_tns_WC", "{:.1f}"),
    ("hold WC", "hold_wns_WC", "{:.1f}"),
    ("TNS WC", "hold_tns_WC", "{:.1f}"),
    ("setup BC", "setup_wns_BC", "{:.1f}"),
    ("TNS BC", "setup_tns_BC", "{:.1f}"),
    ("hold BC", "hold_wns_BC", "{:.1f}"),
    ("TNS BC", "hold_tns_BC", "{:.1f}"),
    ("DRC", "drc_violations", "{}"),
    ("unrouted", "unrouted_nets", "{}"),
    ("cells", "instances", "{}"),
    ("area um2", "cell_area_um2", "{:.1f}"),
    ("util %", "utilization_pct", "{:.1f}"),
    ("time s", "run_s", "{:.0f}"),
    ("peak GB", "peak_gb", "{:.2f}"),
    ("result", "result", "{}"),
]

NUMBERS = {key for _, key, form in COLUMNS if form != "{}"}


def read_summary(path):
    figures = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 2:
            figures[words[0]] = words[1]
    return figures


def latest_summary(reports):
    final = reports / "6_summary.rpt"
    if final.is_file():
        return final
    stages = sorted(reports.glob("*_summary.rpt"))
    return stages[-1] if stages else None


def stage_costs(logs):
    """Sum of the stage run times, the largest peak memory of any stage and
    the last stage that ended, with "failed at" where it ended in error."""
    seconds = 0.0
    peak_kb = 0
    ended = None
    for log in sorted(logs.glob("*.log")):
        text = log.read_text(errors="replace")
        for match in STAGE_TIME.finditer(text):
            hours, minutes, secs, memory = match.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
            peak_kb = max(peak_kb, int(memory))
            if not log.name.endswith(".tmp.log"):
                failed = "Command exited with non-zero status" in text
                ended = ("failed at " if failed else "stopped after ") + log.stem
    return seconds, peak_kb, ended


def route_markers(reports, logs):
    """Markers of a detailed route that ended, or None. The report is
    rewritten while the router runs, so it counts only once the stage log
    holds its run time."""
    route_log = logs / "5_2_route.log"
    drc_report = reports / "5_route_drc.rpt"
    if not route_log.is_file() or not drc_report.is_file():
        return None
    if not STAGE_TIME.search(route_log.read_text(errors="replace")):
        return None
    text = drc_report.read_text(errors="replace")
    return len(re.findall(r"^\s*violation type:", text, re.MULTILINE))


# =============================================================================
# Judgement
# =============================================================================


def judge(figures, final):
    if not final:
        return figures.get("ended", "stopped")
    reasons = []
    for key, value in figures.items():
        if re.search(r"_(wns|tns)_", key) and float(value) < 0:
            reasons.append("slack")
            break
    if figures.get("drc_violations") != "0":
        reasons.append("DRC")
    if figures.get("unrouted_nets") != "0":
        reasons.append("unrouted")
    missing = [key for key in NUMBERS - {"run_s", "peak_gb"} if key not in figures]
    if missing:
        reasons.append("missing " + ",".join(sorted(missing)))
    return "fail " + " ".join(reasons) if reasons else "pass"


def module_row(flow_dir, design):
    reports = flow_dir / "reports" / "asap7" / design / "base"
    logs = flow_dir / "logs" / "asap7" / design / "base"
    summary = latest_summary(reports)
    figures = read_summary(summary) if summary else {}
    figures["design"] = design
    figures.setdefault("stage", "none")
    seconds, peak_kb, ended = stage_costs(logs) if logs.is_dir() else (0.0, 0, None)
    figures["run_s"] = seconds
    figures["peak_gb"] = peak_kb / 1024 / 1024
    if ended:
        figures["ended"] = ended

    # A route whose final report failed still gives its marker count.
    if "drc_violations" not in figures and logs.is_dir():
        markers = route_markers(reports, logs)
        if markers is not None:
            figures["drc_violations"] = markers
    figures["result"] = judge(figures, summary is not None and summary.name == "6_summary.rpt")
    return figures


def cell(figures, key, form):
    value = figures.get(key)
    if value is None:
        return "-"
    if form == "{}":
        return str(value)
    return form.format(float(value))


# =============================================================================
# Main
# =============================================================================


def main():
    parser = argparse.ArgumentParser(description="Figures of the unit layouts in one table")
    parser.add_argument("--root", required=True, help="folder of the layouts, one a module")
    parser.add_argument("--suffix", default="_reduced", help="folder name after the module")
    parser.add_argument("--output", help="file that receives the table too")
    parser.add_argument("modules", nargs="+")
    args = parser.parse_args()

    rows = []
    for module in args.modules:
        flow_dir = Path(args.root) / (module + args.suffix)
        rows.append(module_row(flow_dir, module))

    header = [title for title, _, _ in COLUMNS]
    table = [[cell(row, key, form) for _, key, form in COLUMNS] for row in rows]
    widths = [max(len(line[i]) for line in [header] + table) for i in range(len(header))]

    lines = []
    for line in [header] + table:
        lines.append("  ".join(text.rjust(width) if index not in (0, 1, len(header) - 1)
                               else text.ljust(width)
                               for index, (text, width) in enumerate(zip(line, widths))).rstrip())
    passed = sum(1 for row in rows if row["result"] == "pass")
    lines.append(f"{passed} of {len(rows)} layouts passed")
    text = "\n".join(lines) + "\n"

    sys.stdout.write(text)
    if args.output:
        Path(args.output).write_text(text)
    return 0 if passed == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
