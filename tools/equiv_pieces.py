#!/usr/bin/env python3
# =============================================================================
# equiv_pieces.py : equivalence of a design piece by piece
# =============================================================================
"""Prove a design equal to its RTL one piece at a time.

A split module is checked with every submodule as a black box, compared at
its pins, and each submodule instance (one per set of parameters) becomes a
piece of its own. Any other module is checked whole. Every piece is
synthesized by gatesyn with its stages kept as hints, written as a reference
by gatesyn ref, and proved by eqcheck. The run fails unless every piece is
proved (exit status 0 of eqcheck).

The sources (rtl/ and the macro models) are copied once at the start, and
every piece is read from that copy, so that the pieces of one run agree.

A proof is kept with a digest of its inputs: the piece's reference, its
boxes, the synthesis script, constraints, libraries and tool versions. A later run
whose digest is the same takes the kept proof, because synthesis gives the
same netlist from the same inputs; --again proves every piece anew.
"""

import argparse
import concurrent.futures
import hashlib
import json
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

SYNTH = os.environ.get("SYNTH", "gatesyn")
EQUIV = os.environ.get("EQUIV", "eqcheck")
SCRIPT = Path(__file__).resolve().parent / "equiv_synth.tcl"
READER = Path(__file__).resolve().parent / "synth_read.tcl"

# =============================================================================
# Design sources
# =============================================================================


def list_sources(path, root):
    """Sources of a file list, with the lists that it names by -f."""
    words = []
    for line in Path(path).read_text().splitlines():
        words += line.split("//")[0].split()
    sources = []
    index = 0
    while index < len(words):
        word = words[index]
        if word == "-f":
            index += 1
            sources += list_sources(root / words[index], root)
        elif word.endswith((".sv", ".v")):
            sources.append(word)
        index += 1
    return sources


def rtl_modules(file_list, root, macro_dir):
    """Modules declared in the RTL sources, macro models left out."""
    modules = set()
    for source in list_sources(file_list, root):
        if Path(source).parent == Path(macro_dir):
            continue
        text = (root / source).read_text()
        modules.update(re.findall(r"^\s*module\s+(\w+)", text, re.M))
    return modules


# =============================================================================
# Boxes and parameters
# =============================================================================


def literal_value(text):
    """Decimal value of a sized literal as the box comments write it."""
    match = re.fullmatch(r"(\d+)'(s?)([bhd])([0-9a-fA-F_]+)", text.strip())
    if not match:
        raise ValueError(f"parameter value not understood: {text}")
    width, signed, base, digits = match.groups()
    value = int(digits.replace("_", ""), {"b": 2, "h": 16, "d": 10}[base])
    if signed and value >> (int(width) - 1):
        value -= 1 << int(width)
    return str(value)


def read_boxes(path, modules):
    """Boxes of a reference: name, module and parameters of each."""
    text = Path(path).read_text()
    described = {}
    for name, module, values in re.findall(
        r"^//\s*(\S+):\s*(\w+)\s*#\((.*)\)\s*$", text, re.M
    ):
        parameters = [
            f"{key}={literal_value(value)}"
            for key, value in re.findall(r"\.(\w+)\(([^()]*)\)", values)
        ]
        described[name] = (module, parameters)
    boxes = []
    for name in re.findall(r"^module\s+(\w+)", text, re.M):
        module, parameters = described.get(name, (name, []))
        if module in modules:
            boxes.append((name, module, parameters))
    return boxes


# =============================================================================
# One piece
# =============================================================================


class Piece:
    def __init__(self, name, module, parameters, parent):
        self.name = name
        self.module = module
        self.parameters = parameters
        self.parent = parent
        self.boxes = []
        self.result = "not run"
        self.detail = ""
        self.cells = "-"
        self.registers = "-"
        self.seconds = 0.0
        self.digest = ""


def run(command, log, timeout, cwd):
    with open(log, "w") as output:
        try:
            return subprocess.run(
                command, stdout=output, stderr=subprocess.STDOUT,
                cwd=cwd, timeout=timeout,
            ).returncode
        except subprocess.TimeoutExpired:
            return None


def write_reference(piece, settings, folder):
    """Reference of the piece, with its submodules boxed if it is split."""
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    command = [SYNTH, "ref", "--top", piece.module, "--boxes-by-parameters"]
    for library in settings.libraries:
        command += ["--lib", library]
    for box in piece.boxes:
        command += ["--blackbox", box]
    for parameter in piece.parameters:
        command += ["-G", parameter]
    command += ["-f", settings.file_list, "-o", str(folder / "ref.v"),
                "--findings", str(folder / "ref.findings")]
    status = run(command, folder / "ref.log", 600, settings.sources)
    if status != 0 or not (folder / "ref.v").exists():
        raise RuntimeError(f"reference of {piece.name} failed, see {folder}/ref.log")


def digest(piece, settings, folder):
    """Digest of everything that decides the netlist and the claim.

    The budgets are left out, because a proof under one budget holds under
    any other.
    """
    hasher = hashlib.sha256()
    for path in (folder / "ref.v", folder / "ref.v.boxes", SCRIPT, READER, Path(settings.sdc)):
        hasher.update(path.read_bytes() if path.exists() else b"-")
    words = [piece.module, *piece.parameters, *piece.boxes, *settings.libraries,
             settings.dont_use, settings.versions]
    hasher.update("\n".join(words).encode())
    return hasher.hexdigest()


def plan(settings):
    """Pieces of the design, split modules first, each set of parameters once."""
    modules = rtl_modules(settings.sources / settings.file_list, settings.sources,
                          settings.macro_dir)
    pieces = {}
    queue = [Piece(settings.top, settings.top, [], "")]
    while queue:
        piece = queue.pop(0)
        if piece.name in pieces:
            continue
        pieces[piece.name] = piece
        folder = settings.root / piece.name / "plan"
        if piece.module in settings.split:
            piece.boxes = sorted(modules - {piece.module})
        write_reference(piece, settings, folder)
        piece.digest = digest(piece, settings, folder)
        if piece.module in settings.split:
            children = read_boxes(folder / "ref.v.boxes", modules)
            for name, module, parameters in children:
                queue.append(Piece(name, module, parameters, piece.name))
    return list(pieces.values())


def write_job(piece, settings, folder):
    libraries = ", ".join(f"'{library}'" for library in settings.libraries)
    lines = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/net.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{piece.module}'",
        f"verilog_design2_top: '{piece.module}'",
        f"liberty_files: [{libraries}]",
        "mode: replace",
        "golden_x: free",
        "coarse_cells: true",
        f"budget_wall_s: {settings.budget}",
        f"budget_rss_gb: {settings.memory}",
        f"threads: {settings.threads}",
        "report_json: 'report.json'",
        "log_file: 'detail.log'",
        "hints: ['in/stages']",
    ]

    # A piece without a clock, such as the add-compare-select, names none.
    reference = (folder / "in" / "ref.v").read_text()
    if re.search(r"^\s*input\s+i_clk\s*;", reference, re.M):
        lines.insert(lines.index("coarse_cells: true") + 1, "clock: ['i_clk']")
    (folder / "job.yaml").write_text("\n".join(lines) + "\n")


def recall(piece, settings):
    """Takes the kept result of the piece if its digest is the current one."""
    record = settings.root / piece.name / "result.json"
    if not record.exists():
        return False
    kept = json.loads(record.read_text())
    if kept.get("digest") != piece.digest:
        return False
    for key in ("result", "cells", "registers", "seconds"):
        setattr(piece, key, kept[key])
    piece.detail = ", ".join(filter(None, [kept.get("detail"), f"run {kept['date']}"]))
    return True


def check(piece, settings):
    """Synthesis and equivalence of one piece; the result is kept on it."""
    started = time.monotonic()
    record = settings.root / piece.name / "result.json"
    if not settings.again and recall(piece, settings) and piece.result == "proved":
        return piece

    folder = settings.root / piece.name / "run"
    if folder.exists():
        shutil.rmtree(folder)
    shutil.copytree(settings.root / piece.name / "plan", folder / "in")
    synth_folder = folder / "synth"
    synth_folder.mkdir(parents=True)
    command = [
        SYNTH, str(SCRIPT), piece.module, settings.file_list, settings.sdc,
        str(synth_folder), str(settings.threads), " ".join(settings.libraries),
        settings.dont_use, " ".join(piece.parameters), " ".join(piece.boxes),
    ]
    status = run(command, folder / "synth.log", settings.synth_timeout, settings.sources)
    netlist = synth_folder / f"{piece.module}.v"
    if status != 0 or not netlist.exists():
        piece.result = "synthesis failed" if status is not None else "synthesis timed out"
        piece.detail = str(folder / "synth.log")
        piece.seconds = time.monotonic() - started
        return piece

    results = (synth_folder / "results.rpt").read_text()
    for key in ("cells", "registers"):
        match = re.search(rf"^{key}\s+(\d+)", results, re.M)
        setattr(piece, key, match.group(1) if match else "?")

    inputs = folder / "in"
    shutil.copy(netlist, inputs / "net.v")
    if (inputs / "stages").exists():
        shutil.rmtree(inputs / "stages")
    shutil.copytree(synth_folder / "stages", inputs / "stages")
    write_job(piece, settings, folder)

    status = run([EQUIV, "--config", "job.yaml"], folder / "eqcheck.log",
                 settings.budget + 300, cwd=folder)
    log = (folder / "eqcheck.log").read_text(errors="replace")
    verdicts = re.findall(r"Verdict: (.*)", log)
    verdict = verdicts[-1] if verdicts else ""
    if status == 0 and verdict.startswith("EQUIVALENT"):
        piece.result = "proved"
    elif status == 0:
        piece.result = "no verdict"
    elif status is None:
        piece.result = "timed out"
    elif status == 1:
        piece.result = "not equal"
    elif status == 2:
        piece.result = "no answer"
    else:
        piece.result = f"error {status}"
    open_points = re.search(r"(\d+) compare points are not decided", verdict)
    unpartnered = re.findall(r"(\d+) registers have no partner", log)
    notes = []
    if open_points:
        notes.append(f"{open_points.group(1)} points open")
    if unpartnered:
        notes.append(f"{unpartnered[-1]} registers without partner")
    if status != 0 and not notes:
        notes.append(verdict[:60] or "no verdict")
    piece.detail = ", ".join(notes)
    piece.seconds = time.monotonic() - started
    record.write_text(json.dumps({
        "digest": piece.digest, "result": piece.result, "detail": piece.detail,
        "cells": piece.cells, "registers": piece.registers, "seconds": piece.seconds,
        "date": time.strftime("%Y-%m-%d %H:%M UTC", time.gmtime()),
    }, indent=1) + "\n")
    return piece


# =============================================================================
# Table
# =============================================================================


def table(pieces):
    header = ("Piece", "Parent", "Parameters", "Cells", "Registers", "Result", "s", "Detail")
    rows = [header] + [
        (p.name, p.parent or "-", " ".join(p.parameters) or "-", p.cells,
         p.registers, p.result, f"{float(p.seconds):.0f}", p.detail or "-")
        for p in pieces
    ]
    widths = [max(len(row[i]) for row in rows) for i in range(len(header))]
    lines = []
    for index, row in enumerate(rows):
        lines.append("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
        if index == 0:
            lines.append("  ".join("-" * width for width in widths))
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--top", required=True)
    parser.add_argument("--file-list", required=True)
    parser.add_argument("--sdc", required=True)
    parser.add_argument("--root", required=True, type=Path)
    parser.add_argument("--libraries", required=True)
    parser.add_argument("--dont-use", default="")
    parser.add_argument("--macro-dir", default="dv/macros")
    parser.add_argument("--split", default="")
    parser.add_argument("--only", default="", help="check only these pieces and those below")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--threads", type=int, default=1)
    parser.add_argument("--budget", type=int, default=1200)
    parser.add_argument("--memory", type=int, default=4)
    parser.add_argument("--synth-timeout", type=int, default=1800)
    parser.add_argument("--plan", action="store_true",
                        help="list the pieces with their kept results, run nothing")
    parser.add_argument("--again", action="store_true", help="prove kept pieces anew")
    settings = parser.parse_args()
    settings.libraries = settings.libraries.split()
    settings.split = set(settings.split.split())
    settings.root = settings.root.resolve()
    settings.root.mkdir(parents=True, exist_ok=True)
    settings.sdc = str(Path(settings.sdc).resolve())

    # A listing copies to a folder of its own, to leave a run's copy alone.
    settings.sources = settings.root / ("sources-plan" if settings.plan else "sources")
    if settings.sources.exists():
        shutil.rmtree(settings.sources)
    for folder in ("rtl", settings.macro_dir):
        shutil.copytree(folder, settings.sources / folder)

    settings.versions = " ".join(
        subprocess.run([tool, "--version"], capture_output=True, text=True).stdout.strip()
        for tool in (SYNTH, EQUIV))
    pieces = plan(settings)
    # A piece is chosen by its name or module, or by those of a piece above it.
    chosen = set(settings.only.split())
    by_name = {piece.name: piece for piece in pieces}

    def is_chosen(piece):
        while piece:
            if piece.name in chosen or piece.module in chosen:
                return True
            piece = by_name.get(piece.parent)
        return False

    selected = [p for p in pieces if not chosen or is_chosen(p)]
    print(f"equiv: {len(pieces)} pieces, {len(selected)} to check, in {settings.root}", flush=True)
    # Without a run the table shows the kept result of each piece whose
    # inputs have not changed since.
    if settings.plan:
        for piece in selected:
            recall(piece, settings)
        print(table(selected))
        failed = [p for p in selected if p.result != "proved"]
        print(f"equiv: {len(selected) - len(failed)} of {len(selected)} pieces proved "
              f"for the current sources")
        return 1 if failed else 0

    with concurrent.futures.ThreadPoolExecutor(max_workers=settings.jobs) as pool:
        futures = {pool.submit(check, piece, settings): piece for piece in selected}
        for future in concurrent.futures.as_completed(futures):
            piece = futures[future]
            try:
                future.result()
            except (OSError, RuntimeError, subprocess.SubprocessError) as failure:
                piece.result, piece.detail = "error", str(failure)
            print(f"equiv: {piece.name} {piece.result} {piece.detail}".rstrip(), flush=True)

    summary = table(selected)
    (settings.root / "summary.txt").write_text(summary + "\n")
    print(summary)
    failed = [p for p in selected if p.result != "proved"]
    if failed:
        print(f"equiv: {len(failed)} of {len(selected)} pieces without a proof")
        return 1
    print(f"equiv: all {len(selected)} pieces proved")
    return 0


if __name__ == "__main__":
    sys.exit(main())
