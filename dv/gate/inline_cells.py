#!/usr/bin/env python3
"""usage: inline_cells.py NETLIST OUT CELL_MODEL...
       inline_cells.py --cell-test TESTBENCH CELL_MODEL..."""

import re
import sys

PRIMITIVES = {
    "and": ("&", False),
    "or": ("|", False),
    "xor": ("^", False),
    "nand": ("&", True),
    "nor": ("|", True),
    "xnor": ("^", True),
    "buf": (None, False),
    "not": (None, True),
}

CELL_SUFFIX = "_ASAP7_75t_R"


def read_cell_models(paths):
    cells = {}
    for path in paths:
        text = open(path).read()
        for match in re.finditer(r"^module\s+(\w+)\s*\(([^)]*)\);(.*?)^endmodule", text, re.M | re.S):
            name, body = match.group(1), match.group(3)
            function = body.split("specify")[0]
            outputs = []
            for declaration in re.findall(r"^\s*output\s+([^;]+);", function, re.M):
                outputs += [pin.strip() for pin in declaration.split(",")]
            inputs = []
            for declaration in re.findall(r"^\s*input\s+([^;]+);", function, re.M):
                inputs += [pin.strip() for pin in declaration.split(",")]

            # a cell built only from primitive gates, in any order
            gates = re.findall(r"^\s*(\w+)\s*\(([^;]*)\);", function, re.M)
            if not gates or any(gate not in PRIMITIVES for gate, _ in gates):
                continue
            drivers = {}
            for gate, terminals in gates:
                terminals = [terminal.strip() for terminal in terminals.split(",")]
                drivers[terminals[0]] = (gate, terminals[1:])

            def expand(net, depth=0):
                if depth > 50:
                    raise ValueError("loop in cell " + name)
                if net in inputs:
                    return "{" + net + "}"
                if re.fullmatch(r"1'b[01]", net):
                    return net
                gate, operands = drivers[net]
                operator, invert = PRIMITIVES[gate]
                terms = [expand(operand, depth + 1) for operand in operands]
                expression = terms[0] if operator is None else "(" + f" {operator} ".join(terms) + ")"
                return "~" + expression if invert else expression

            cells[name] = {"inputs": inputs, "outputs": {output: expand(output) for output in outputs}}
    return cells


def connect(expression, pins):
    return re.sub(r"\{(\w+)\}", lambda match: "(" + pins[match.group(1)] + ")", expression)


def event(edge, net):
    return None if re.fullmatch(r"\d+'[bh][01]", net) else f"{edge} {net}"


# Flops follow their Liberty functions. An unknown set or reset makes the
# state unknown, as the platform's flop tables do, so a reset tree that is not
# yet settled cannot hide behind an optimistic if. Flops on the same clock, set
# and reset share one always block, which Icarus runs about ten times faster
# than one block per flop.
def flop(kind, pins, state):
    if not kind.startswith(("DFFHQN", "DFFHQx", "DFFASRHQN")):
        return None
    output = "Q" if kind.startswith("DFFHQx") else "QN"
    if not pins.get(output):
        return [], None, None
    declaration = [f"  reg {state};", f"  assign {pins[output]} = {state};"]
    data = pins["D"] if output == "Q" else f"~({pins['D']})"
    if not kind.startswith("DFFASRHQN"):
        return declaration, (pins["CLK"],), [f"{state} <= {data};"]
    key = (pins["CLK"], pins["RESETN"], pins["SETN"])
    return declaration, key, [f"{state} <= 1'b0;", f"{state} <= 1'b1;", f"{state} <= 1'bx;", f"{state} <= {data};"]


def flop_block(key, statements):
    if len(key) == 1:
        return [f"  always @(posedge {key[0]}) begin"] + ["    " + item[0] for item in statements] + ["  end"]
    clock, reset, preset = key
    events = [event("posedge", clock), event("negedge", reset), event("negedge", preset)]
    conditions = [
        f"if (({preset}) === 1'b0) begin",
        f"end else if (({reset}) === 1'b0) begin",
        f"end else if (({preset}) !== 1'b1 || ({reset}) !== 1'b1) begin",
        "end else begin",
    ]
    lines = ["  always @(" + " or ".join(item for item in events if item) + ")"]
    for branch, condition in enumerate(conditions):
        lines.append("    " + condition)
        lines += ["      " + item[branch] for item in statements]
    return lines + ["    end"]


def cell_test(cells, path):
    width = max(len(cell["inputs"]) for cell in cells.values())
    lines = ["`timescale 1ns / 1ps", "", "module tb_gate_cells;", "", f"  reg [{width - 1}:0] in;", "  integer errors;", ""]
    checks = []
    for index, (name, cell) in enumerate(sorted(cells.items())):
        pins = {pin: f"in[{bit}]" for bit, pin in enumerate(cell["inputs"])}
        connections = [f".{pin}({net})" for pin, net in pins.items()]
        for output, expression in cell["outputs"].items():
            lines.append(f"  wire model_{index}_{output};")
            lines.append(f"  wire inline_{index}_{output} = {connect(expression, pins)};")
            connections.append(f".{output}(model_{index}_{output})")
            checks.append(f"        if (model_{index}_{output} !== inline_{index}_{output}) begin")
            checks.append("          errors = errors + 1;")
            checks.append(f'          $display("{name} {output} inputs %b: model %b inline %b", in, model_{index}_{output}, inline_{index}_{output});')
            checks.append("        end")
        lines.append(f"  {name} cell_{index} ({', '.join(connections)});")
    lines += [
        "",
        "  // every input in 0, 1 and x",
        "  integer code;",
        "  integer digit;",
        "  integer rest;",
        "  initial begin",
        "    errors = 0;",
        f"    for (code = 0; code < {3 ** width}; code = code + 1) begin",
        "      rest = code;",
        f"      for (digit = 0; digit < {width}; digit = digit + 1) begin",
        "        in[digit] = rest % 3 == 2 ? 1'bx : rest % 3;",
        "        rest = rest / 3;",
        "      end",
        "      #1;",
    ]
    lines += checks
    lines += [
        "    end",
        f'    $display("gate cells: {len(cells)} cells, %0d mismatches", errors);',
        '    if (errors == 0) $display("GATE CELLS PASS");',
        '    else $display("GATE CELLS FAIL");',
        "    $finish;",
        "  end",
        "",
        "endmodule",
    ]
    with open(path, "w") as target:
        target.write("\n".join(lines) + "\n")


def main():
    if len(sys.argv) < 4:
        sys.exit(__doc__)
    cells = read_cell_models(sys.argv[3:])
    if sys.argv[1] == "--cell-test":
        cell_test(cells, sys.argv[2])
        return
    header = re.compile(r"^\s*(\w+" + CELL_SUFFIX + r")\s+(\S+)\s*\($")
    connection = re.compile(r"^\s*\.(\w+)\((.*)\),?$")
    counts = {"assign": 0, "flop": 0}
    unknown = set()
    pending_attributes = []
    flops = 0
    groups = {}

    with open(sys.argv[1]) as source, open(sys.argv[2], "w") as target:
        lines = iter(source)
        for line in lines:
            if line.lstrip().startswith("(*"):
                pending_attributes.append(line)
                continue
            if line.startswith("endmodule"):
                for key, statements in groups.items():
                    target.writelines(line + "\n" for line in flop_block(key, statements))
                groups = {}
            match = header.match(line)
            if not match:
                target.writelines(pending_attributes)
                pending_attributes = []
                target.write(line)
                continue
            pending_attributes = []

            # one connection per line up to the closing parenthesis
            kind = match.group(1)
            pins = {}
            for line in lines:
                if line.strip() == ");":
                    break
                pin = connection.match(line)
                if not pin:
                    sys.exit(f"inline_cells: cannot parse connection {line.strip()!r} of {kind}")
                # an escaped name ends at white space, so keep one after it
                value = pin.group(2).strip()
                pins[pin.group(1)] = value + " " if "\\" in value else value

            if kind in cells:
                for output, expression in cells[kind]["outputs"].items():
                    if not pins.get(output):
                        continue
                    if any(not pins.get(name) for name in re.findall(r"\{(\w+)\}", expression)):
                        sys.exit(f"inline_cells: {kind} {match.group(2)} has an open input")
                    target.write(f"  assign {pins[output]} = {connect(expression, pins)};\n")
                counts["assign"] += 1
                continue
            flops += 1
            result = flop(kind, pins, f"gate_ff_{flops}")
            if result is None:
                unknown.add(kind)
                continue
            declaration, key, statements = result
            target.writelines(line + "\n" for line in declaration)
            if key is not None:
                groups.setdefault(key, []).append(statements)
            counts["flop"] += 1

    if unknown:
        sys.exit("inline_cells: no model for " + " ".join(sorted(unknown)))
    print(f"inline_cells: {counts['assign']} combinational cells, {counts['flop']} flops")


if __name__ == "__main__":
    main()
