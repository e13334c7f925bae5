#!/usr/bin/env python3
# =============================================================================
# liberty_cells.py : Verilog cell models from Liberty functions
# =============================================================================
"""Standard cells of a netlist written from their Liberty functions.

Usage: liberty_cells.py [--prefix PREFIX] [--bench BENCH.sv] OUT.v NETLIST.v LIB...
       liberty_cells.py --inline OUT.v NETLIST.v LIB...

The first form writes one module per cell type that the netlist uses, and with
--bench a testbench that runs each of them beside the stock model of the same
name. The second writes the netlist again with every cell instance replaced by
its logic. A cell that the libraries do not describe by functions, ff or latch
groups stops the script.
"""

import argparse
import re
import sys

CELL_SUFFIX = "_ASAP7_75t_R"


class LibertyError(Exception):
    pass


# -----------------------------------------------------------------------------
# Liberty reading
# -----------------------------------------------------------------------------
GROUP_RE = re.compile(r"^\s*(\w+)\s*\(\s*([^)]*?)\s*\)\s*\{")
ATTR_RE = re.compile(r'^\s*(\w+)\s*:\s*"?([^";]*?)"?\s*;')
KEPT_ATTRS = ("direction", "function", "clocked_on", "next_state", "clear", "preset",
              "clear_preset_var1", "clear_preset_var2", "enable", "data_in")


def read_cells(paths, wanted):
    """Returns {cell: {"pins": {name: attrs}, "order": [...], "ff": ..., ...}}."""
    cells = {}
    for path in paths:
        stack = []
        cell = None
        with open(path) as lib:
            for line in lib:
                group = GROUP_RE.match(line)
                opens = line.count("{")
                closes = line.count("}")
                if group and opens:
                    kind, name = group.group(1), group.group(2)
                    stack.append((kind, name))
                    if kind == "cell" and name in wanted:
                        cell = {"pins": {}, "order": [], "ff": None, "latch": None,
                                "statetable": False}
                        cells[name] = cell
                    elif cell is not None and kind == "pin" and len(stack) == 3:
                        cell["pins"][name] = {}
                        cell["order"].append(name)
                    elif cell is not None and kind in ("ff", "latch") and len(stack) == 3:
                        states = [state.strip() for state in name.split(",")]
                        cell[kind] = {"states": states}
                    elif cell is not None and kind == "statetable":
                        cell["statetable"] = True
                    opens -= 1
                elif cell is not None and stack:
                    attr = ATTR_RE.match(line)
                    kind, name = stack[-1]
                    if attr and attr.group(1) in KEPT_ATTRS and len(stack) == 3:
                        if kind == "pin":
                            cell["pins"][name][attr.group(1)] = attr.group(2)
                        elif kind in ("ff", "latch"):
                            cell[kind][attr.group(1)] = attr.group(2)
                for _ in range(opens):
                    stack.append(("", ""))
                for _ in range(closes):
                    if not stack:
                        raise LibertyError(f"{path}: unbalanced braces")
                    kind, _name = stack.pop()
                    if kind == "cell":
                        cell = None
        if stack:
            raise LibertyError(f"{path}: unterminated group {stack[-1][0]}")
    return cells


# -----------------------------------------------------------------------------
# Function expressions
# -----------------------------------------------------------------------------
# Liberty precedence, loosest first: | and +, then & * and juxtaposition, then
# ^, then the prefix ! and postfix '. Every operation is parenthesized in the
# output because Verilog binds & tighter than ^.
TOKEN_RE = re.compile(r"\s*(?:([A-Za-z_][A-Za-z0-9_]*)|([01])|(.))")


def tokenize(text):
    tokens = []
    position = 0
    text = text.strip()
    while position < len(text):
        match = TOKEN_RE.match(text, position)
        if match.group(1):
            tokens.append(("name", match.group(1)))
        elif match.group(2):
            tokens.append(("const", match.group(2)))
        elif match.group(3).strip():
            tokens.append(("op", match.group(3)))
        position = match.end()
    return tokens


class ExpressionParser:
    def __init__(self, text, pins, states):
        self.text = text
        self.tokens = tokenize(text)
        self.position = 0
        self.pins = pins
        self.states = states

    def peek(self):
        return self.tokens[self.position] if self.position < len(self.tokens) else (None, None)

    def take(self):
        token = self.peek()
        self.position += 1
        return token

    def fail(self, reason):
        raise LibertyError(f"function \"{self.text}\": {reason}")

    def parse(self):
        result = self.parse_or()
        if self.position != len(self.tokens):
            self.fail("trailing tokens")
        return result

    def parse_or(self):
        terms = [self.parse_and()]
        while self.peek() in (("op", "|"), ("op", "+")):
            self.take()
            terms.append(self.parse_and())
        return terms[0] if len(terms) == 1 else "(" + " | ".join(terms) + ")"

    def parse_and(self):
        factors = [self.parse_xor()]
        while True:
            kind, value = self.peek()
            if (kind, value) in (("op", "&"), ("op", "*")):
                self.take()
            elif not (kind in ("name", "const") or value in ("!", "(")):
                break
            factors.append(self.parse_xor())
        return factors[0] if len(factors) == 1 else "(" + " & ".join(factors) + ")"

    def parse_xor(self):
        operands = [self.parse_unary()]
        while self.peek() == ("op", "^"):
            self.take()
            operands.append(self.parse_unary())
        return operands[0] if len(operands) == 1 else "(" + " ^ ".join(operands) + ")"

    def parse_unary(self):
        kind, value = self.take()
        if (kind, value) == ("op", "!"):
            result = "~" + self.parse_unary()
        elif (kind, value) == ("op", "("):
            result = self.parse_or()
            if self.take() != ("op", ")"):
                self.fail("missing )")
        elif kind == "name" and value in self.pins:
            result = "{" + value + "}"
        elif kind == "name" and value in self.states:
            result = "{@" + value + "}"
        elif kind == "const":
            result = "1'b" + value
        else:
            self.fail(f"unexpected {value}")
        while self.peek() == ("op", "'"):
            self.take()
            result = "~" + result
        return result


def expression(text, pins, states=()):
    return ExpressionParser(text, pins, states).parse()


# -----------------------------------------------------------------------------
# Module text
# -----------------------------------------------------------------------------
def pin_lists(name, cell):
    inputs, outputs = [], []
    for pin in cell["order"]:
        direction = cell["pins"][pin].get("direction")
        if direction == "input":
            inputs.append(pin)
        elif direction == "output":
            outputs.append(pin)
        else:
            raise LibertyError(f"{name}: pin {pin} has direction {direction}")
    return inputs, outputs


def edge_terms(text, names):
    """Sensitivity term and level test of a single-pin clock or enable."""
    match = re.fullmatch(r"\s*(!?)\s*([A-Za-z_]\w*)\s*", text)
    if not match or match.group(2) not in names:
        raise LibertyError(f"clock \"{text}\" is not one pin or its inverse")
    inverted, pin = match.groups()
    pin = "{" + pin + "}"
    return ("negedge " if inverted else "posedge ") + pin, ("~" if inverted else "") + pin


# A cell's body is a list of (output pin or None, line). Pins appear as {PIN}
# and the cell's own state and wires as {@NAME}, so the same text serves as a
# module and, with nets put in, inline in a netlist.
def cell_body(name, cell):
    if cell["statetable"]:
        raise LibertyError(f"{name}: statetable cells are not supported")
    inputs, outputs = pin_lists(name, cell)
    storage = cell["ff"] or cell["latch"]
    states = storage["states"] if storage else []
    body = []
    if storage:
        state, state_inverse = states
        body.append((None, f"  reg {{@{state}}};"))
        if any(re.search(rf"\b{state_inverse}\b", cell["pins"][pin].get("function", ""))
               for pin in outputs):
            body.append((None, f"  wire {{@{state_inverse}}} = ~{{@{state}}};"))
        body.extend((None, line) for line in storage_text(name, cell, state, set(inputs)))

    for pin in outputs:
        function = cell["pins"][pin].get("function")
        if function is None:
            raise LibertyError(f"{name}: output {pin} has no function")
        body.append((pin, f"  assign {{{pin}}} = {expression(function, set(inputs), set(states))};"))
    return body


PLACEHOLDER_RE = re.compile(r"\{(@?)(\w+)\}")


def fill(line, pins, local):
    return PLACEHOLDER_RE.sub(lambda match: local(match.group(2)) if match.group(1)
                              else pins[match.group(2)], line)


def module_text(name, cell, prefix):
    inputs, outputs = pin_lists(name, cell)
    lines = [f"module {prefix}{name} ("]
    ports = [f"  input  {pin}" for pin in inputs] + [f"  output {pin}" for pin in outputs]
    lines.append(",\n".join(ports))
    lines.append(");")
    identity = {pin: pin for pin in inputs + outputs}
    lines.extend(fill(line, identity, lambda local: local) for _, line in cell_body(name, cell))
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def storage_text(name, cell, state, inputs):
    state = "{@" + state + "}"
    lines = []
    if cell["ff"]:
        ff = cell["ff"]
        clock_edge, _ = edge_terms(ff["clocked_on"], inputs)
        next_state = expression(ff["next_state"], inputs)
        clear = expression(ff["clear"], inputs) if "clear" in ff else None
        preset = expression(ff["preset"], inputs) if "preset" in ff else None
        if clear and preset:
            # The winner of clear and preset is sensitive on its own, the
            # other only while the winner is off. The other then takes effect
            # when the winner is released first, as it does in the cell.
            value = {"L": "1'b0", "H": "1'b1"}.get(ff.get("clear_preset_var1"))
            if value is None:
                raise LibertyError(f"{name}: clear_preset_var1 {ff.get('clear_preset_var1')}")
            inverse_used = any(re.search(rf"\b{ff['states'][1]}\b", cell["pins"][pin].get("function", ""))
                               for pin in cell["pins"])
            if inverse_used and ff.get("clear_preset_var2") != {"L": "H", "H": "L"}[ff["clear_preset_var1"]]:
                raise LibertyError(f"{name}: the inverse state is read and clear_preset_var2 is not its inverse")
            first, first_value = (clear, "1'b0") if value == "1'b0" else (preset, "1'b1")
            second, second_value = (preset, "1'b1") if value == "1'b0" else (clear, "1'b0")
            lines.append(f"  wire {{@first_async}} = {first};")
            lines.append(f"  wire {{@second_async}} = {second} & ~{{@first_async}};")
            lines.append(f"  always @({clock_edge} or posedge {{@first_async}} or posedge {{@second_async}})")
            lines.append(f"    if ({{@first_async}}) {state} <= {first_value};")
            lines.append(f"    else if ({{@second_async}}) {state} <= {second_value};")
            lines.append(f"    else {state} <= {next_state};")
        elif clear or preset:
            level, value = (clear, "1'b0") if clear else (preset, "1'b1")
            lines.append(f"  wire {{@async_level}} = {level};")
            lines.append(f"  always @({clock_edge} or posedge {{@async_level}})")
            lines.append(f"    if ({{@async_level}}) {state} <= {value};")
            lines.append(f"    else {state} <= {next_state};")
        else:
            lines.append(f"  always @({clock_edge})")
            lines.append(f"    {state} <= {next_state};")
    else:
        latch = cell["latch"]
        if "clear" in latch or "preset" in latch:
            raise LibertyError(f"{name}: latches with clear or preset are not supported")
        _, enable = edge_terms(latch["enable"], inputs)
        data = expression(latch["data_in"], inputs)
        lines.append("  always @*")
        lines.append(f"    if ({enable}) {state} = {data};")
    return lines


# -----------------------------------------------------------------------------
# Comparison testbench
# -----------------------------------------------------------------------------
# One input changes per step, so a clock edge never meets a data change in the
# same time step and neither model depends on event order. An output is
# checked wherever the stock model gives 0 or 1.
def bench_text(cells, used, prefix, steps):
    lines = ["module tb_liberty_cells;",
             "  integer errors = 0;",
             "  integer checks = 0;",
             "  integer seed = 1;",
             ""]
    for index, name in enumerate(used):
        inputs, outputs = pin_lists(name, cells[name])
        tag = f"c{index}"
        lines.append(f"  reg  [{len(inputs) - 1}:0] {tag}_in;")
        lines.append(f"  wire [{len(outputs) - 1}:0] {tag}_stock;")
        lines.append(f"  wire [{len(outputs) - 1}:0] {tag}_model;")
        for kind, module in (("stock", name), ("model", prefix + name)):
            connections = [f".{pin}({tag}_in[{bit}])" for bit, pin in enumerate(inputs)]
            connections += [f".{pin}({tag}_{kind}[{bit}])" for bit, pin in enumerate(outputs)]
            lines.append(f"  {module} u_{kind}_{tag} ({', '.join(connections)});")
        lines.append("")

    lines.append("  task automatic check_outputs(input string cell_name, input integer width,")
    lines.append("                              input logic [7:0] stock, input logic [7:0] model);")
    lines.append("    for (int bit_index = 0; bit_index < width; bit_index++) begin")
    lines.append("      if (stock[bit_index] === 1'b0 || stock[bit_index] === 1'b1) begin")
    lines.append("        checks = checks + 1;")
    lines.append("        if (model[bit_index] !== stock[bit_index]) begin")
    lines.append("          errors = errors + 1;")
    lines.append("          if (errors <= 20)")
    lines.append("            $display(\"ERROR %s output %0d: model %b, stock %b\", cell_name, bit_index,")
    lines.append("                     model[bit_index], stock[bit_index]);")
    lines.append("        end")
    lines.append("      end")
    lines.append("    end")
    lines.append("  endtask")
    lines.append("")
    lines.append("  initial begin")
    for index in range(len(used)):
        lines.append(f"    c{index}_in = $random(seed);")
    lines.append("    #1;")
    lines.append(f"    repeat ({steps}) begin")
    for index, name in enumerate(used):
        inputs, _ = pin_lists(name, cells[name])
        lines.append(f"      c{index}_in[$unsigned($random(seed)) % {len(inputs)}] ^= 1'b1;")
    lines.append("      #1;")
    for index, name in enumerate(used):
        _, outputs = pin_lists(name, cells[name])
        lines.append(f"      check_outputs(\"{name}\", {len(outputs)}, c{index}_stock, c{index}_model);")
    lines.append("    end")
    lines.append(f"    $display(\"STATS {len(used)} cells, %0d output checks\", checks);")
    lines.append(f"    if (errors == 0 && checks >= {len(used) * steps // 2})")
    lines.append("      $display(\"RESULT: PASS liberty_cells\");")
    lines.append("    else")
    lines.append("      $display(\"RESULT: FAIL liberty_cells, %0d mismatches in %0d checks\", errors, checks);")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


# -----------------------------------------------------------------------------
# Netlist with cells written inline
# -----------------------------------------------------------------------------
# The netlist is read a line at a time and every standard-cell instance is
# replaced by its body. Other lines, the macro instances among them, pass
# unchanged. State and local wires take the instance name as a prefix, which
# is unique in the module.
INSTANCE_RE = re.compile(r"^\s*(\w+" + CELL_SUFFIX + r")\s+(\\\S+|\w+)\s*\(\s*$")
CONNECTION_RE = re.compile(r"^\s*\.(\w+)\((.*)\),?\s*$")
INSTANCE_END_RE = re.compile(r"^\s*\);\s*$")


def net_text(text):
    text = text.strip()
    return text + " " if text.startswith("\\") else text


def inline_netlist(netlist, out_path, bodies, cells):
    count = 0
    with open(netlist) as text, open(out_path, "w") as out:
        instance = None
        for number, line in enumerate(text, 1):
            if instance is None:
                match = INSTANCE_RE.match(line)
                if match:
                    instance = (match.group(1), match.group(2).lstrip("\\"), {})
                else:
                    out.write(line)
                continue
            name, instance_name, pins = instance
            if INSTANCE_END_RE.match(line):
                inputs, outputs = pin_lists(name, cells[name])
                missing = [pin for pin in inputs if not pins.get(pin)]
                unknown = [pin for pin in pins if pin not in inputs and pin not in outputs]
                if missing or unknown:
                    raise LibertyError(f"{netlist}:{number}: {instance_name} has pins "
                                       f"unconnected {missing} or unknown {unknown}")
                local = lambda local_name: f"\\{instance_name}/{local_name} "
                for output, body_line in bodies[name]:
                    if output is None or pins.get(output):
                        out.write(fill(body_line, pins, local) + "\n")
                instance = None
                count += 1
                continue
            match = CONNECTION_RE.match(line)
            if not match:
                raise LibertyError(f"{netlist}:{number}: unexpected line in {instance_name}")
            pins[match.group(1)] = net_text(match.group(2))
        if instance is not None:
            raise LibertyError(f"{netlist}: ends inside {instance[1]}")
    return count


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def used_cells(netlist):
    instance = re.compile(r"^\s*(\w+" + CELL_SUFFIX + r")\s")
    used = set()
    with open(netlist) as text:
        for line in text:
            match = instance.match(line)
            if match:
                used.add(match.group(1))
    return sorted(used)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--prefix", default="")
    parser.add_argument("--bench")
    parser.add_argument("--steps", type=int, default=4000)
    parser.add_argument("--inline", action="store_true")
    parser.add_argument("out")
    parser.add_argument("netlist")
    parser.add_argument("libs", nargs="+")
    arguments = parser.parse_args()

    used = used_cells(arguments.netlist)
    if not used:
        raise LibertyError(f"{arguments.netlist}: no standard cell found")
    cells = read_cells(arguments.libs, set(used))
    missing = [name for name in used if name not in cells]
    if missing:
        raise LibertyError("cells missing from the libraries: " + " ".join(missing))

    if arguments.inline:
        bodies = {name: cell_body(name, cells[name]) for name in used}
        count = inline_netlist(arguments.netlist, arguments.out, bodies, cells)
        print(f"{count} instances of {len(used)} cell types written inline to {arguments.out}")
    else:
        with open(arguments.out, "w") as out:
            out.write("// Written by liberty_cells.py from the Liberty functions of the cells\n")
            out.write(f"// used in {arguments.netlist.split('/')[-1]}.\n\n")
            for name in used:
                out.write(module_text(name, cells[name], arguments.prefix) + "\n")
        print(f"{len(used)} cell types written to {arguments.out}")
    if arguments.bench:
        if not arguments.prefix:
            raise LibertyError("--bench needs --prefix, so that both models can be instantiated")
        with open(arguments.bench, "w") as bench:
            bench.write(bench_text(cells, used, arguments.prefix, arguments.steps))


if __name__ == "__main__":
    try:
        main()
    except LibertyError as error:
        print(f"ERROR {error}", file=sys.stderr)
        sys.exit(1)
