#!/usr/bin/env python3
# =============================================================================
# glue_piece.py : own logic of a module as a piece of its own
# =============================================================================
"""Cut the own logic of a module out of its netlist with boxed children.

The input is `gatesyn json` of a netlist in which every child is a black
box. The piece holds every library cell of that netlist. Each net that
joins such a cell to a box pin or to a port of the module becomes a port of
the piece, an output where a cell of the piece drives it and an input
otherwise. Nets between boxes and ports alone stay outside the piece.

The wrapper is the module again, with the piece as one instance beside the
boxes, so that a netlist of the piece can be checked against the RTL of the
module with the same boxes. With --inline the cells of a netlist of the
piece, such as the routed one, are written into the module itself in place
of that instance.
"""

import argparse
import json
import re
import sys
from pathlib import Path

CONSTANTS = {"0": "1'b0", "1": "1'b1", "x": "1'bx", "z": "1'bz"}

# =============================================================================
# Netlist
# =============================================================================


def bus(names):
    """Concatenation of bit names, highest bit first, as a pin takes it."""
    if len(names) == 1:
        return names[0]
    return "{ " + ", ".join(reversed(names)) + " }"


def identifier(name):
    """The name as Verilog takes it, escaped where it is no plain word."""
    if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_$]*", name):
        return name
    return f"\\{name} "


def cell_lines(name, kind, connections):
    lines = [f"  {kind} {identifier(name)} ("]
    pins = [f"    .{pin}({value})" for pin, value in connections]
    lines.append(",\n".join(pins))
    lines.append("  );")
    return lines


class Design:
    def __init__(self, data, top):
        self.module = data["modules"][top]
        self.library = {name for name, module in data["modules"].items() if name != top}
        self.directions = {
            name: {pin: port["direction"] for pin, port in module["ports"].items()}
            for name, module in data["modules"].items() if name != top
        }

        # Library cells belong to the piece, and every other instance is a box.
        self.cells = {}
        self.boxes = {}
        for name, cell in self.module["cells"].items():
            (self.cells if cell["type"] in self.library else self.boxes)[name] = cell

        # Each bit is named by the first port that holds it.
        self.port_bit = {}
        for port, info in self.module["ports"].items():
            for index, bit in enumerate(info["bits"]):
                if isinstance(bit, int) and bit not in self.port_bit:
                    self.port_bit[bit] = (port, index, len(info["bits"]))

    def bit_name(self, bit):
        """Name of a bit in the module and its wrapper."""
        if not isinstance(bit, int):
            return CONSTANTS[bit]
        if bit in self.port_bit:
            port, index, width = self.port_bit[bit]
            return port if width == 1 else f"{port}[{index}]"
        return f"n{bit}"


# =============================================================================
# Piece
# =============================================================================


def piece_ports(design):
    """Ports of the piece: name, direction and the bit that each carries."""
    driven = set()
    inside = set()
    for cell in design.cells.values():
        pins = design.directions[cell["type"]]
        for pin, bits in cell["connections"].items():
            for bit in bits:
                if not isinstance(bit, int):
                    continue
                inside.add(bit)
                if pins.get(pin) == "output":
                    driven.add(bit)

    # A port or a box pin names the net where it leaves the piece. Of several
    # box pins the one that faces the piece by its prefix is taken, an o_ pin
    # for an input of the piece and an i_ pin for an output.
    candidates = {}
    for name in sorted(design.boxes):
        for pin, bits in design.boxes[name]["connections"].items():
            for index, bit in enumerate(bits):
                if isinstance(bit, int) and bit in inside:
                    label = pin if len(bits) == 1 else f"{pin}_{index}"
                    facing = pin.startswith("i_" if bit in driven else "o_")
                    candidates.setdefault(bit, []).append((not facing, f"{name}_{label}"))
    outside = {bit: min(names)[1] for bit, names in candidates.items()}
    for bit, (port, index, width) in design.port_bit.items():
        if bit in inside:
            outside[bit] = port if width == 1 else f"{port}_{index}"

    ports = []
    used = set()
    for bit in sorted(outside):
        name = re.sub(r"\W", "_", outside[bit])
        if name in used:
            name = f"{name}_n{bit}"
        used.add(name)
        ports.append((name, "output" if bit in driven else "input", bit))
    return ports


def write_piece(design, name, ports):
    port_of = {bit: port for port, _, bit in ports}
    lines = [f"module {name} ("]
    lines.append(",\n".join(f"  {direction} {port}" for port, direction, _ in ports))
    lines.append(");")

    inner = set()
    for cell in design.cells.values():
        for bits in cell["connections"].values():
            inner.update(bit for bit in bits if isinstance(bit, int) and bit not in port_of)
    lines += [f"  wire n{bit};" for bit in sorted(inner)]

    def net(bit):
        if not isinstance(bit, int):
            return CONSTANTS[bit]
        return port_of.get(bit, f"n{bit}")

    for cell_name in sorted(design.cells):
        cell = design.cells[cell_name]
        connections = [(pin, bus([net(bit) for bit in bits]))
                       for pin, bits in cell["connections"].items()]
        lines += cell_lines(cell_name, cell["type"], connections)
    lines.append("endmodule")
    return lines


# =============================================================================
# Wrapper
# =============================================================================


def write_wrapper(design, top, name, ports):
    module_ports = design.module["ports"]
    lines = [f"module {top} ("]
    lines.append(",\n".join(
        f"  {info['direction']} " + (f"[{len(info['bits']) - 1}:0] " if len(info["bits"]) > 1 else "")
        + port for port, info in module_ports.items()))
    lines.append(");")

    wires = set()
    for cell in list(design.boxes.values()):
        for bits in cell["connections"].values():
            wires.update(bit for bit in bits if isinstance(bit, int))
    wires.update(bit for _, _, bit in ports)
    lines += [f"  wire n{bit};" for bit in sorted(wires) if bit not in design.port_bit]

    # A port that shares its net with an earlier port is driven from it.
    for port, info in module_ports.items():
        for index, bit in enumerate(info["bits"]):
            target = port if len(info["bits"]) == 1 else f"{port}[{index}]"
            source = design.bit_name(bit)
            if source != target:
                if info["direction"] != "output":
                    raise ValueError(f"input {target} shares the net of {source}")
                lines.append(f"  assign {target} = {source};")

    for box_name in sorted(design.boxes):
        box = design.boxes[box_name]
        connections = [(pin, bus([design.bit_name(bit) for bit in bits]))
                       for pin, bits in box["connections"].items()]
        lines += cell_lines(box_name, box["type"], connections)
    if name:
        lines += cell_lines("u_glue", name, [(port, design.bit_name(bit)) for port, _, bit in ports])
    lines.append("endmodule")
    return lines


# =============================================================================
# Piece inlined
# =============================================================================


def write_inlined(design, top, ports, piece):
    """The wrapper with the cells of the piece in place of its instance.

    The checker names the registers of an instance by its path, and the
    synthesis stages given as hints name them without one, so a piece checked
    inside the wrapper leaves the hints unused. Cells and their names are
    taken from the piece as they are, and only nets change: a port of the
    piece becomes the net of the wrapper that it met, and an inner net gets
    a name of its own.
    """
    outer = {port: design.bit_name(bit) for port, _, bit in ports}
    missing = sorted(set(outer) - set(piece["ports"]))
    if missing:
        raise ValueError(f"the netlist of the piece lacks the ports {', '.join(missing[:5])}")

    # One name for each net of the piece, an input port's first. An output
    # that shares its net with another port, or that is tied, is assigned.
    name_of = {}
    assigns = []
    ordered = sorted(piece["ports"].items(), key=lambda item: item[1]["direction"] != "input")
    for port, info in ordered:
        if len(info["bits"]) != 1:
            raise ValueError(f"port {port} of the piece is not one bit wide")
        bit = info["bits"][0]
        if not isinstance(bit, int):
            if info["direction"] == "input":
                raise ValueError(f"input {port} of the piece is tied")
            assigns.append(f"  assign {outer[port]} = {CONSTANTS[bit]};")
        elif bit not in name_of:
            name_of[bit] = outer[port]
        elif info["direction"] == "output":
            assigns.append(f"  assign {outer[port]} = {name_of[bit]};")
        else:
            raise ValueError(f"input {port} of the piece shares the net of {name_of[bit]}")

    def net(bit):
        if not isinstance(bit, int):
            return CONSTANTS[bit]
        return name_of.get(bit, f"p{bit}")

    lines = write_wrapper(design, top, None, ports)[:-1]
    inner = set()
    for cell in piece["cells"].values():
        for bits in cell["connections"].values():
            inner.update(bit for bit in bits if isinstance(bit, int) and bit not in name_of)
    body = [f"  wire p{bit};" for bit in sorted(inner)]
    body += assigns
    for cell_name in sorted(piece["cells"]):
        cell = piece["cells"][cell_name]
        connections = [(pin, bus([net(bit) for bit in bits]))
                       for pin, bits in cell["connections"].items()]
        body += cell_lines(cell_name, cell["type"], connections)
    return lines + body + ["endmodule"]


# =============================================================================
# Main
# =============================================================================


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--json", required=True, type=Path, help="gatesyn json of the netlist")
    parser.add_argument("--top", required=True, help="module whose own logic is cut out")
    parser.add_argument("--name", required=True, help="module name of the piece")
    parser.add_argument("--piece", type=Path, help="netlist of the piece")
    parser.add_argument("--wrapper", type=Path, help="module with the piece inside")
    parser.add_argument("--inline", type=Path, help="gatesyn json of a netlist of the piece")
    parser.add_argument("--flat", type=Path, help="module with the cells of --inline inside")
    args = parser.parse_args()
    if not (args.piece and args.wrapper) and not (args.inline and args.flat):
        parser.error("give --piece and --wrapper, or --inline and --flat")

    design = Design(json.loads(args.json.read_text()), args.top)
    if not design.cells:
        print(f"glue_piece: {args.top} holds no library cell", file=sys.stderr)
        return 1
    ports = piece_ports(design)
    header = [f"// Written by tools/glue_piece.py from the netlist of {args.top}"]

    if args.inline:
        piece = json.loads(args.inline.read_text())["modules"][args.name]
        args.flat.write_text("\n".join(header + write_inlined(design, args.top, ports, piece)) + "\n")
        print(f"glue_piece: {args.top} with the {len(piece['cells'])} cells of {args.name} inlined")
        return 0

    args.piece.write_text("\n".join(header + write_piece(design, args.name, ports)) + "\n")
    args.wrapper.write_text("\n".join(header + write_wrapper(design, args.top, args.name, ports)) + "\n")
    outputs = sum(1 for _, direction, _ in ports if direction == "output")
    print(f"glue_piece: {args.name}, {len(design.cells)} cells, {len(design.boxes)} boxes, "
          f"{len(ports) - outputs} inputs, {outputs} outputs")
    return 0


if __name__ == "__main__":
    sys.exit(main())
