#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw one-line RTL mutants and run them
# =============================================================================

import argparse
import collections
import concurrent.futures
import hashlib
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants.tsv"
COLUMNS = ["id", "file", "line", "old", "new", "unit", "kind", "test", "result"]
RANDOM_TEXT = "Ormoc-MLSE one-line mutants"
RANDOM_BYTES = 1 << 20
COPY_ITEMS = ["Makefile", "rtl", "dv", "scripts", "tools", "mk", "sw"]
NOT_RUN = "not run yet"
PENDING = "pending"
NOT_PROVED = "not proved"
WAIVED = "waived"
EQUIVALENT = "equivalent"
EQY_JOBS = 2

HEADER = """\
# Deliberate test bugs. Each row is a one-line fault that is applied to a copy
# of the tree under the build folder, never to the product, to check that the
# named test fails on it. The draw is reproducible (scripts/mutants.py draw).
# A row leaves the table only if its line is gone, and a later draw only adds
# rows. Results: killed, survived, waived (with its reason in the
# verification document), equivalent (proved by the eqy or sby job of its row
# in formal/mutants/), not proved (its job ran and did not close), not run
# yet, or pending.
"""

# =============================================================================
# Tests of each unit
# =============================================================================

# Keyed by folder, or by file name where a folder holds several units
UNIT_TESTS = {
    "bcjr": "bcjr_reduced",
    "cfo": "cfo_coarse_reduced cfo_fine_reduced",
    "cpr": "cpr_n2_reduced cpr_step_reduced",
    "csr": "csr_reduced",
    "frm": "frm_reduced_lock frm_reduced_lof",
    "in": "in_reduced_windows in_reduced_los in_reduced_blank",
    "llr": "llr_reduced llr_reduced_stall",
    "meq": "meq_fir_reduced",
    "mon": "csr_reduced",
    "tap": "tap_acq_reduced tap_fail_reduced",
    "tgt": "tgt_fixed_reduced",
    "top": "top_clean_reduced",
    "orm_cordic": "common_cordic",
    "orm_fifo": "common_fifo",
    "orm_pp_queue": "common_pp_queue",
    "orm_ram_1r1w": "common_ram",
    "orm_ram_sp": "common_ram",
    "orm_recip": "common_recip",
    "orm_reset_pipe": "common_reset_pipe",
}


def unit_of(path):
    folder = path.parent.name
    return path.stem if folder == "common" else folder


# =============================================================================
# Fault operators
# =============================================================================

CONTROL_WORDS = re.compile(
    r"\b(if|else|case|unique|priority)\b|state|valid|ready|_en\b|enable|==|!=|[<>]=?"
)
DECLARATION = re.compile(
    r"^\s*(logic|wire|reg|bit|int|localparam|parameter|input|output|inout|typedef|"
    r"import|module|endmodule|function|endfunction|task|genvar|`|//|end\b|begin\b|"
    r"default:|\)\s*;|\);|\w+_t\b|orm_\w+\s*(#|\w+\s*\())"
)
ASSIGN_START = re.compile(r"^\s*[A-Za-z_][\w\.\[\]:+\-' ]*?\s*<=")


def strip_comment(text):
    return text.split("//", 1)[0]


def operator_sites(text):
    """Every (start, end, replacement, label) the fixed operator list allows."""
    code = strip_comment(text)
    sites = []
    skip_until = 0
    match = ASSIGN_START.match(code)
    if match:
        skip_until = match.end()

    def add(pattern, replacement, label, start=0):
        for found in re.finditer(pattern, code):
            if found.start() >= max(start, 0):
                sites.append((found.start(1), found.end(1), replacement, label))

    # Comparison and equality
    add(r"[^=!<>]\s*(==)\s*[^=]", "!=", "swap == and !=")
    add(r"(!=)[^=]", "==", "swap == and !=")
    add(r"[^<>=!](<=)[^=]", "<", "swap < and <=", skip_until)
    add(r"[^<>=!](<)[^<=]", "<=", "swap < and <=")
    add(r"[^<>=!-](>=)", ">", "swap > and >=")
    add(r"[^<>=\-](>)[^>=]", ">=", "swap > and >=")

    # Arithmetic and logic
    add(r"[\w\)\]]\s*(\+)\s*[\w\(']", "-", "swap + and -")
    add(r"[\w\)\]]\s*(-)\s*[\w\(']", "+", "swap + and -")
    add(r"[^&](&&)[^&]", "||", "swap && and ||")
    add(r"(\|\|)", "&&", "swap && and ||")
    add(r"[\w\)\]]\s*(&)\s*[\w\(~!]", "|", "swap & and |")
    add(r"[\w\)\]]\s*(\|)\s*[\w\(~!]", "&", "swap & and |")

    # Conditions and negations
    for found in re.finditer(r"\bif\s*(\()", code):
        depth = 0
        for index in range(found.start(1), len(code)):
            depth += {"(": 1, ")": -1}.get(code[index], 0)
            if depth == 0:
                inner = code[found.start(1) + 1:index]
                sites.append((found.start(1), index + 1, f"(!({inner}))", "invert a condition"))
                break
    add(r"[^!=](!)[\w\(]", "", "drop a negation")
    add(r"(~)[\w\(]", "", "drop a negation")

    # Constants
    add(r"(1'b0)", "1'b1", "invert a bit constant")
    add(r"(1'b1)", "1'b0", "invert a bit constant")
    for found in re.finditer(r"(?<![\w'\.])(\d+)(?![\w'\.])", code):
        value = int(found.group(1))
        sites.append((found.start(1), found.end(1), str(value + 1), "constant off by one"))

    sites = [site for site in sites if site[0] >= 0]
    sites.sort()
    return sites


def mutate(text, pick):
    sites = operator_sites(text)
    start, end, replacement, _ = sites[pick % len(sites)]
    return text[:start] + replacement + text[end:]


# =============================================================================
# Candidate lines
# =============================================================================

def rtl_files():
    files = sorted((ROOT / "rtl").glob("*/*.sv"))
    return [path for path in files if not path.stem.endswith("_pkg")]


def candidate_lines():
    """Lines of logic outside declarations and assertion blocks, by kind."""
    pools = {"control": [], "datapath": []}
    for path in rtl_files():
        guarded = False
        block_comment = False
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            stripped = text.strip()
            if block_comment:
                block_comment = "*/" not in stripped
                continue
            if stripped.startswith("/*"):
                block_comment = "*/" not in stripped
                continue
            if re.match(r"`ifndef\s+SYNTHESIS|//\s*synopsys\s+translate_off", stripped):
                guarded = True
            if guarded:
                if re.match(r"`endif|//\s*synopsys\s+translate_on", stripped):
                    guarded = False
                continue
            if not stripped or DECLARATION.match(stripped) or "\t" in text:
                continue
            if not operator_sites(text):
                continue
            code = strip_comment(text)
            match = ASSIGN_START.match(code)
            if match:
                code = code[:match.end() - 2] + "=" + code[match.end():]
            kind = "control" if CONTROL_WORDS.search(code) else "datapath"
            relative = path.relative_to(ROOT).as_posix()
            pools[kind].append(f"{relative}:{number}")
    return pools


def random_source(path):
    """A fixed byte stream for shuf, made from a fixed text."""
    with open(path, "wb") as stream:
        counter = 0
        written = 0
        while written < RANDOM_BYTES:
            block = hashlib.sha256(f"{RANDOM_TEXT} {counter}".encode()).digest()
            stream.write(block)
            written += len(block)
            counter += 1


def shuf(lines, count, source):
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.split()


# =============================================================================
# Table
# =============================================================================

def read_table():
    rows = []
    if not TABLE.exists():
        return rows
    for text in TABLE.read_text().splitlines():
        if not text or text.startswith("#") or text.startswith("id\t"):
            continue
        rows.append(dict(zip(COLUMNS, text.split("\t"))))
    return rows


def write_table(rows):
    with open(TABLE, "w") as stream:
        stream.write(HEADER)
        stream.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            stream.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def draw(arguments):
    rows = read_table()
    if rows and not arguments.add:
        sys.exit("mutants: the table exists; later draws only add rows (--add)")
    build = Path(arguments.build)
    build.mkdir(parents=True, exist_ok=True)
    source = build / "random_source.bin"
    random_source(source)

    taken = {f"{row['file']}:{row['line']}" for row in rows}
    pools = candidate_lines()
    passing = set(arguments.passing.split())
    half = arguments.count // 2
    shares = (("control", arguments.count - half), ("datapath", half))
    if arguments.kind:
        shares = ((arguments.kind, arguments.count),)
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    for kind, count in shares:
        pool = [site for site in pools[kind] if site not in taken]
        for site in shuf(pool, count, source):
            relative, number = site.rsplit(":", 1)
            path = ROOT / relative
            old = path.read_text().splitlines()[int(number) - 1]
            pick = int(hashlib.sha256(f"{site} {old}".encode()).hexdigest(), 16)
            unit = unit_of(path)
            rows.append({
                "id": f"m{next_id:02d}",
                "file": relative,
                "line": number,
                "old": old.strip(),
                "new": mutate(old, pick).strip(),
                "unit": unit,
                "kind": kind,
                "test": UNIT_TESTS[unit],
                "result": PENDING if unit in passing else NOT_RUN,
            })
            next_id += 1
    write_table(rows)
    print(f"mutants: {len(rows)} rows in {TABLE.relative_to(ROOT)}")


# =============================================================================
# Runs
# =============================================================================

def apply(row, tree):
    """Writes the mutant into the copy; False when its line is gone."""
    path = tree / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if number - 1 < len(lines) and lines[number - 1].strip() == row["old"]:
        index = number - 1
    elif len(matches) == 1:
        index = matches[0]
    else:
        return False
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def copy_tree(tree):
    if tree.exists():
        shutil.rmtree(tree)
    tree.mkdir(parents=True)
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc", "build", "obj_dir")
    for item in COPY_ITEMS:
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, tree / item, ignore=ignore)
        elif source.exists():
            shutil.copy2(source, tree / item)


def shell(command, log, cwd, timeout, environment=None):
    with open(log, "w") as stream:
        try:
            process = subprocess.run(["bash", "-c", command], cwd=cwd, stdout=stream,
                                     stderr=subprocess.STDOUT, timeout=timeout,
                                     env=environment)
            return process.returncode
        except subprocess.TimeoutExpired:
            return None


def definition(tree, test):
    text = (tree / "build" / "test" / test / "test.def").read_text()
    values = {}
    for line in text.splitlines():
        key, _, value = line.partition("=")
        values[key] = subprocess.run(["bash", "-c", f"printf %s {value}"],
                                     capture_output=True, text=True).stdout
    return values


# One lock a test, so that rows sharing a test generate its stimulus once and
# the others copy it from the store of the test runner.
GENERATION_LOCKS = {}
GENERATION_LOCKS_GUARD = threading.Lock()


def generate(tree, test, timeout, stimulus_cache):
    """Writes the test's stimulus through the runner; False when it failed."""
    with GENERATION_LOCKS_GUARD:
        lock = GENERATION_LOCKS.setdefault(test, threading.Lock())
    environment = dict(os.environ,
                       STIMULUS_CACHE=str(stimulus_cache) if stimulus_cache else "none")
    with lock:
        shell(f"scripts/run_tests.sh --generate build/test build/test/verilator.models {test}",
              tree / "build" / f"generate_{test}.log", tree, timeout + 60, environment)
    status = tree / "build" / "test" / test / "gen.status"
    return status.exists() and status.read_text().strip() == "0"


def run_test(tree, test, timeout, stimulus_cache):
    """Returns killed, survived, timeout or error, with the log path."""
    values = definition(tree, test)
    environment = dict(os.environ, TEST_DIR=values["TEST_DIR"])
    test_dir = tree / values["TEST_DIR"]
    test_dir.mkdir(parents=True, exist_ok=True)
    if values["GEN"] and not generate(tree, test, timeout, stimulus_cache):
        return "error", test_dir / "gen.log"
    log = test_dir / "sim.log"
    status = shell(values["SIM_RUN"], log, tree, timeout, environment)
    if status is None:
        return "timeout", log
    text = log.read_text(errors="replace")
    passed = re.search(rf"^PASS {re.escape(test)}\s*$", text, re.M)
    failed = re.search(r"FAIL|Error|ERROR|Fatal|FATAL|Assertion failed", text)
    if status == 0 and passed and not failed:
        return "survived", log
    return "killed", log


def lint(tree, test, make):
    """Checks that the mutant still elaborates in the test's own file list."""
    result = subprocess.run(make + ["-s", "qa-mutant-lint", f"QA_TEST={test}"],
                            cwd=tree, capture_output=True, text=True)
    (tree / "build" / "lint.log").write_text(result.stdout + result.stderr)
    return result.returncode == 0


def add_sources(tree, source):
    """Beside the mutated copy: the unchanged sources in gold/rtl/, and the
    jobs and macro models that the proofs read."""
    shutil.copytree(ROOT / "rtl", tree / "gold" / "rtl", dirs_exist_ok=True)
    shutil.copytree(source / "formal", tree / "formal", dirs_exist_ok=True)
    shutil.copytree(source / "dv" / "macros", tree / "dv" / "macros", dirs_exist_ok=True)


def prove(row, tree, timeout):
    """Proves the mutated copy equal to the sources with eqy."""
    config = ROOT / "formal" / "mutants" / f"{row['id']}.eqy"
    if not config.exists():
        return "error", f"no equivalence job {config.relative_to(ROOT)}"
    add_sources(tree, ROOT)
    shutil.copy2(config, tree / config.name)
    log = tree / "eqy.log"
    status = shell(f"eqy -f -j {EQY_JOBS} -d eqy {config.name}", log, tree, timeout)
    if status is None:
        return "timeout", str(log)
    text = log.read_text(errors="replace")
    if status == 0 and "DONE (PASS" in text:
        return EQUIVALENT, ""
    return NOT_PROVED, str(log)


def lay_out_miter(row, tree, source):
    """Adds the sources in gold/rtl/ and the row's job to a tree whose rtl/
    holds the mutant, as the job's miter reads them."""
    add_sources(tree, source)
    shutil.copy2(source / "formal" / "mutants" / f"{row['id']}.sby", tree / f"{row['id']}.sby")


def prove_miter(row, tree, timeout):
    """Proves the mutated copy equal to the sources with the row's sby job."""
    config = ROOT / "formal" / "mutants" / f"{row['id']}.sby"
    if not config.exists():
        return "error", f"no job {config.relative_to(ROOT)}"
    lay_out_miter(row, tree, ROOT)
    log = tree / "sby.log"
    status = shell(f"sby -f {config.name}", log, tree, timeout)
    if status is None:
        return "timeout", str(log)
    text = log.read_text(errors="replace")
    if status != 0 or "DONE (PASS" not in text or "DONE (FAIL" in text:
        return NOT_PROVED, str(log)
    return EQUIVALENT, ""


PROOF_JOBS = {"sby": prove_miter, "eqy": prove}


def is_proof(row):
    """A row whose test names proof jobs only."""
    return set(row["test"].split()) <= set(PROOF_JOBS)


def tree_command(arguments):
    """Lays out the miter of one row for make formal: the mutant applied to
    the rtl/ of the source tree, and the unchanged sources beside it."""
    row = next((row for row in read_table() if row["id"] == arguments.id), None)
    if row is None:
        sys.exit(f"mutants: no row {arguments.id}")
    source = Path(arguments.source).resolve()
    out = Path(arguments.out).resolve()
    if out.exists():
        shutil.rmtree(out)
    out.mkdir(parents=True)
    shutil.copytree(source / "rtl", out / "rtl")
    if not apply(row, out):
        sys.exit(f"mutants: the line of {row['id']} is gone from {row['file']}")
    lay_out_miter(row, out, source)


def run_row(row, build, timeout, keep, make, stimulus_cache):
    """Runs one row; a crash of the runner itself is an error, never a pass."""
    start = time.time()
    try:
        return run_row_checked(row, build, timeout, keep, make, stimulus_cache)
    except (OSError, subprocess.SubprocessError) as failure:
        return "error", f"runner: {failure}", int(time.time() - start)


def tail(path, count=15):
    """The last lines of a log, indented, for the console."""
    try:
        lines = Path(path).read_text(errors="replace").splitlines()[-count:]
    except OSError as failure:
        lines = [f"(no log: {failure})"]
    return "".join(f"    | {line}\n" for line in lines)


def run_row_checked(row, build, timeout, keep, make, stimulus_cache):
    """Applies one mutant to its own copy and runs its tests."""
    start = time.time()
    tree = build / row["id"]
    copy_tree(tree)
    if not apply(row, tree):
        outcome, detail = "line gone", ""
    elif is_proof(row):
        # A row with both jobs is proved in two parts, and each must pass.
        outcome, detail = EQUIVALENT, ""
        for job in row["test"].split():
            outcome, detail = PROOF_JOBS[job](row, tree, timeout)
            if outcome != EQUIVALENT:
                break
    else:
        tests = row["test"].split()
        subprocess.run(make + ["-s", "qa-test-defs", f"TESTS={' '.join(tests)}"],
                       cwd=tree, check=True, capture_output=True)
        outcome, detail = "survived", ""
        for test in tests:
            if not lint(tree, test, make):
                outcome, detail = "no build", str(tree / "build" / "lint.log")
                break
            verdict, log = run_test(tree, test, timeout, stimulus_cache)
            if verdict != "survived":
                outcome, detail = verdict, f"{test} {log}"
                break
    if outcome in ("killed", "survived") and not keep:
        shutil.rmtree(tree / "build", ignore_errors=True)
    return outcome, detail, int(time.time() - start)


def count_table(results):
    """Counts of a run by kind and result, as a text table."""
    columns = ["killed", EQUIVALENT, WAIVED, "survived", NOT_PROVED, "other"]
    counts = collections.Counter()
    for row, outcome, _ in results:
        if row["result"] == WAIVED and outcome == "survived":
            column = WAIVED
        else:
            column = outcome if outcome in columns else "other"
        counts[row["kind"], column] += 1
        counts["total", column] += 1
    kinds = sorted({row["kind"] for row, _, _ in results}) + ["total"]
    lines = [f"{'kind':10s}" + "".join(f"{column:>12s}" for column in columns) + f"{'total':>8s}"]
    for kind in kinds:
        values = [counts[kind, column] for column in columns]
        lines.append(f"{kind:10s}" + "".join(f"{value:12d}" for value in values)
                     + f"{sum(values):8d}")
    return "\n".join(lines)


def run(arguments):
    rows = read_table()
    build = Path(arguments.build).resolve()
    selected = set(arguments.ids.split()) if arguments.ids else None
    make = ["make", "-f", "Makefile", "-f", "mk/qa.mk", "BUILD=build"]
    stimulus_cache = Path(arguments.stimulus_cache).resolve() if arguments.stimulus_cache else None

    chosen = []
    skipped = []
    for row in rows:
        if selected is not None and row["id"] not in selected:
            continue
        if row["result"] == NOT_RUN and selected is None and not arguments.check:
            skipped.append(row)
            continue
        chosen.append(row)

    # The proofs, which are the longest rows, start first, so that the last
    # rows to finish are short.
    chosen.sort(key=lambda row: (is_proof(row), len(row["test"].split())), reverse=True)

    outcomes = {row["id"]: (NOT_RUN, "") for row in skipped}
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        futures = {pool.submit(run_row, row, build, arguments.timeout, arguments.keep, make,
                               stimulus_cache): row
                   for row in chosen}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            outcome, detail, seconds = future.result()
            outcomes[row["id"]] = (outcome, detail)
            print(f"{row['id']} {outcome:9s} {seconds:4d} s {row['file']}:{row['line']} {detail}",
                  flush=True)
            if outcome == "error" and detail.endswith(".log"):
                print(tail(detail.split()[-1]), end="", flush=True)

    results = [(row, *outcomes[row["id"]]) for row in rows if row["id"] in outcomes]
    with open(build / "results.tsv", "w") as stream:
        stream.write("id\trecorded\tresult\tdetail\n")
        for row, outcome, detail in results:
            stream.write(f"{row['id']}\t{row['result']}\t{outcome}\t{detail}\n")
    if arguments.update:
        for row in rows:
            outcome = outcomes.get(row["id"], ("", ""))[0]
            recorded = ("killed", "survived", EQUIVALENT, NOT_PROVED)
            if outcome in recorded and row["result"] != WAIVED:
                row["result"] = outcome
        write_table(rows)

    print(f"mutants: {len(results)} of {len(rows)} rows run, by kind and result")
    print(count_table(results))

    # A waived row is expected to survive. Every other row must reach its
    # recorded result, killed or equivalent. The check fails where a row does
    # not, and where a row is still recorded as a survivor, not proved or not
    # run.
    expected = {"killed": "killed", EQUIVALENT: EQUIVALENT, WAIVED: "survived"}
    failed = []
    for row, outcome, _ in results:
        want = expected.get(row["result"])
        if want is None:
            failed.append(f"{row['id']} recorded {row['result']}, now {outcome}")
        elif outcome != want:
            note = f"{row['id']} recorded {row['result']}, now {outcome}"
            if row["result"] == WAIVED and outcome in ("killed", EQUIVALENT):
                print(f"mutants: waived row no longer survives: {note}")
            else:
                failed.append(note)
    if arguments.check:
        for line in failed:
            print(f"mutants: FAIL {line}")
        if failed or (selected is None and len(results) != len(rows)):
            print("mutants: FAIL, the whole table did not reach its recorded results")
            return 1
        print("mutants: every row reached its recorded result")
        return 0
    bad = [outcome for row, outcome, _ in results
           if outcome not in ("killed", EQUIVALENT, NOT_RUN) and row["result"] != WAIVED]
    return 1 if bad else 0


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description="One-line RTL mutants")
    commands = parser.add_subparsers(dest="command", required=True)

    draw_parser = commands.add_parser("draw", help="draw lines and write the table")
    draw_parser.add_argument("--build", required=True)
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--passing", default="", help="units whose tests pass now")
    draw_parser.add_argument("--add", action="store_true", help="add rows to the table")
    draw_parser.add_argument("--kind", choices=["control", "datapath"],
                             help="draw every row of this kind")

    run_parser = commands.add_parser("run", help="apply each mutant to a copy and run it")
    run_parser.add_argument("--build", required=True)
    run_parser.add_argument("--ids", default="", help="only these rows")
    run_parser.add_argument("--timeout", type=int, default=900)
    run_parser.add_argument("--keep", action="store_true", help="keep build folders")
    run_parser.add_argument("--update", action="store_true", help="write results to the table")
    run_parser.add_argument("--jobs", type=int, default=1, help="mutants run in parallel")
    run_parser.add_argument("--stimulus-cache", default="",
                            help="stimulus store of the test runner, shared by every row")
    run_parser.add_argument("--check", action="store_true",
                            help="run the whole table and fail where a row misses its "
                                 "recorded result")

    tree_parser = commands.add_parser("tree", help="lay out the sby miter of one row")
    tree_parser.add_argument("--id", required=True)
    tree_parser.add_argument("--source", default=str(ROOT),
                             help="tree whose rtl/ and formal/ the mutant and job come from")
    tree_parser.add_argument("--out", required=True)

    arguments = parser.parse_args()
    if arguments.command == "draw":
        draw(arguments)
        return 0
    if arguments.command == "tree":
        tree_command(arguments)
        return 0
    return run(arguments)


if __name__ == "__main__":
    sys.exit(main())
