#!/usr/bin/env python3
# =============================================================================
# formal_cones.py : readers of registers in a flattened netlist
# =============================================================================
"""Check which registers and ports the registers of some wires reach.

The design is read by Yosys, flattened, and its enables folded into the
flip-flops. From the flip-flops behind the wires of a rule, every path
through logic is followed to the next flip-flop pin or output port. A rule
passes only if every pin reached is one that it allows.

Rules, each --rule FROM=ALLOWED[,ALLOWED..]:
  data_under:WIRE   data pin of a flip-flop enabled by WIRE (high)
  enable_of:WIRES   enable pin of a flip-flop behind WIRES
  data_of:WIRES     data pin of a flip-flop behind WIRES
WIRES is a wire name or a prefix with a trailing '*', and may be followed
by names to leave out, each behind '!' (res_*!res_valid_r).

--enable WIRES=WIRE passes only if the enable pin of every flip-flop behind
WIRES is the wire WIRE itself, active high.
"""

import argparse
import json
import subprocess
import sys
import tempfile
from collections import defaultdict
from pathlib import Path

FLOPS = {"$dff", "$dffe", "$sdff", "$sdffe", "$sdffce", "$adff", "$adffe",
         "$aldff", "$aldffe", "$dffsr", "$dffsre"}
STATE = {"$mem", "$mem_v2", "$memrd", "$memrd_v2", "$memwr", "$memwr_v2",
         "$dlatch", "$adlatch", "$sr", "$check", "$assert", "$assume",
         "$print"}


def netlist(sources, top, defines, yosys):
    with tempfile.TemporaryDirectory() as folder:
        output = Path(folder) / "design.json"
        words = " ".join(f"-D {name}" for name in defines)
        script = (f"read_slang --no-implicit-memories {words} {' '.join(sources)} --top {top}; "
                  f"prep -top {top}; flatten; opt_dff -nosdff; opt_clean; "
                  f"write_json {output}")
        result = subprocess.run([yosys, "-q", "-p", script], capture_output=True, text=True)
        if result.returncode != 0 or not output.exists():
            sys.stderr.write(result.stdout + result.stderr)
            raise SystemExit("cones: Yosys could not read the design")
        return json.loads(output.read_text())["modules"][top]


def matches(name, pattern):
    return name.startswith(pattern[:-1]) if pattern.endswith("*") else name == pattern


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--top", required=True)
    parser.add_argument("--define", action="append", default=[])
    parser.add_argument("--rule", action="append", default=[])
    parser.add_argument("--enable", action="append", default=[])
    parser.add_argument("--yosys", default="yosys")
    parser.add_argument("sources", nargs="+")
    arguments = parser.parse_args()

    module = netlist(arguments.sources, arguments.top, arguments.define, arguments.yosys)
    names = {name: value["bits"] for name, value in module["netnames"].items()
             if not value.get("hide_name")}

    # readers of each bit, the flip-flop behind each bit, output port bits
    readers = defaultdict(list)
    flop_of = {}
    outputs = set()
    for name, cell in module["cells"].items():
        for port, bits in cell["connections"].items():
            direction = cell["port_directions"].get(port, "input")
            for bit in bits:
                if isinstance(bit, str):
                    continue
                if direction == "input":
                    readers[bit].append((name, port))
                elif cell["type"] in FLOPS and port == "Q":
                    flop_of[bit] = name
    for port in module["ports"].values():
        if port["direction"] != "input":
            outputs.update(port["bits"])

    def flops_behind(wires):
        pattern, *excluded = wires.split("!")
        return {flop_of[bit] for name, bits in names.items()
                if matches(name, pattern) and name not in excluded
                for bit in bits if bit in flop_of}

    failures = 0
    for rule in arguments.enable:
        source, wire = rule.split("=", 1)
        starts = flops_behind(source)
        enable = names.get(wire)
        wrong = []
        for name in sorted(starts):
            cell = module["cells"][name]
            polarity = int(str(cell.get("parameters", {}).get("EN_POLARITY", "1")), 2)
            if cell["connections"].get("EN") != enable or polarity != 1:
                wrong.append(name)
        status = "passed" if starts and enable and not wrong else "failed"
        print(f"cones: {source}: {len(starts)} flip-flops enabled by {wire}, {status}")
        for name in wrong[:20]:
            print(f"cones:   other enable: {name}")
        if status != "passed":
            failures += 1

    for rule in arguments.rule:
        source, allowed_text = rule.split("=", 1)
        starts = flops_behind(source)
        if not starts:
            print(f"cones: {source}: no flip-flop found")
            failures += 1
            continue
        allowed = set()
        for item in allowed_text.split(","):
            kind, value = item.split(":", 1)
            if kind == "data_under":
                enable = names.get(value)
                if not enable or len(enable) != 1:
                    raise SystemExit(f"cones: no single-bit wire {value}")
                for name, cell in module["cells"].items():
                    parameters = cell.get("parameters", {})
                    polarity = int(str(parameters.get("EN_POLARITY", "1")), 2)
                    if (cell["type"] in FLOPS and cell["connections"].get("EN") == enable
                            and polarity == 1):
                        allowed.add((name, "D"))
            elif kind == "enable_of":
                allowed.update((name, "EN") for name in flops_behind(value))
            elif kind == "data_of":
                allowed.update((name, "D") for name in flops_behind(value))
            else:
                raise SystemExit(f"cones: unknown rule {kind}")

        # every path from the source flip-flops to the next flip-flop or port
        frontier = [bit for name in starts for bit in module["cells"][name]["connections"]["Q"]]
        seen = set(frontier)
        reached = set()
        bad = []
        while frontier:
            bit = frontier.pop()
            if bit in outputs:
                bad.append(f"output port bit {bit}")
            for name, port in readers[bit]:
                cell = module["cells"][name]
                if cell["type"] in FLOPS:
                    reached.add((name, port))
                    if (name, port) not in allowed:
                        bad.append(f"{name} pin {port}")
                elif cell["type"] in STATE or not cell["type"].startswith("$"):
                    bad.append(f"{name} ({cell['type']}) pin {port}")
                else:
                    for out_port, bits in cell["connections"].items():
                        if cell["port_directions"].get(out_port) == "output":
                            for out_bit in bits:
                                if out_bit not in seen:
                                    seen.add(out_bit)
                                    frontier.append(out_bit)
        status = "passed" if not bad and reached else "failed"
        print(f"cones: {source}: {len(starts)} flip-flops reach {len(reached)} pins, {status}")
        for line in sorted(set(bad))[:20]:
            print(f"cones:   not allowed: {line}")
        if status != "passed":
            failures += 1
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
