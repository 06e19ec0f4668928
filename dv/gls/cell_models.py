#!/usr/bin/env python3
# =============================================================================
# cell_models.py : standard cell models from Liberty functions
# =============================================================================

import argparse
import gzip
import re
import sys
from pathlib import Path

TOKEN = re.compile(r'"(?:[^"\\]|\\.)*"|[{};:(),\n]|\\\n|[^\s{};:(),"]+')
FUNCTION_TOKEN = re.compile(r"\s*([A-Za-z_][A-Za-z0-9_]*|[01]|[!'*&+|^()])")
CELL_TYPE = re.compile(r"^\s*\\?([A-Za-z_][A-Za-z0-9_$]*)\s+\\?\S+\s*\(\s*$")
BRACE = re.compile(r"[{}]")
CONNECTION = re.compile(r"^\s*\.([A-Za-z0-9_]+)\((.*)\),?\s*$")
MODULE = re.compile(r"^module\s+\\?([^\s(]+)")
STATE_VALUE = {"L": "1'b0", "H": "1'b1", "X": "1'bx"}


def fail(message):
    sys.exit(f"cell_models: {message}")


# =============================================================================
# Liberty groups
# =============================================================================

class Group:
    def __init__(self, kind, args):
        self.kind = kind
        self.args = args
        self.attrs = {}
        self.groups = []

    def find(self, kind):
        return [g for g in self.groups if g.kind == kind]


def unquote(token):
    return token[1:-1] if token.startswith('"') else token


def parse_group(tokens, pos, kind, args):
    group = Group(kind, args)
    while tokens[pos] != "}":
        name = tokens[pos]
        if name == "\n":
            pos += 1
        elif tokens[pos + 1] == ":":
            # A simple attribute ends at a semicolon or, without one, at the line end
            end = pos + 2
            while tokens[end] not in (";", "\n"):
                end += 1
            group.attrs[name] = unquote(" ".join(tokens[pos + 2:end]))
            pos = end + 1
        elif tokens[pos + 1] == "(":
            end = tokens.index(")", pos)
            inner = [unquote(t) for t in tokens[pos + 2:end] if t not in (",", "\n")]
            pos = end + 1
            while tokens[pos] == "\n":
                pos += 1
            if tokens[pos] == "{":
                child, pos = parse_group(tokens, pos + 1, name, inner)
                group.groups.append(child)
            elif tokens[pos] == ";":
                pos += 1
        else:
            pos += 1
    return group, pos + 1


def read_cells(path, wanted):
    opener = gzip.open if path.suffix == ".gz" else open
    with opener(path, "rt") as handle:
        text = handle.read()
    cells = {}
    for match in re.finditer(r"^\s*cell\s*\(\s*\"?([A-Za-z0-9_]+)\"?\s*\)\s*\{", text, re.M):
        name = match.group(1)
        if wanted is not None and name not in wanted:
            continue
        depth = 1
        for brace in BRACE.finditer(text, match.end()):
            depth += 1 if brace.group() == "{" else -1
            if depth == 0:
                break
        tokens = [t for t in TOKEN.findall(text[match.end():brace.end()]) if t != "\\\n"]
        cells[name], _ = parse_group(tokens, 0, "cell", [name])
    return cells


# =============================================================================
# Boolean functions
# =============================================================================

def expression(function, names, cell, nets=None):
    """Liberty function text as a Verilog expression over the given names, or
    over the nets connected to them."""
    out = []
    pos = 0
    text = function.strip()
    previous = None
    while pos < len(text):
        match = FUNCTION_TOKEN.match(text, pos)
        if not match:
            fail(f"{cell}: cannot read function {function!r}")
        token = match.group(1)
        pos = match.end()
        operand = token not in "!'*&+|^()" or token in "01"
        if operand and previous is not None and (previous not in "!*&+|^(" or previous in "01"):
            fail(f"{cell}: implicit AND in {function!r} is not supported")
        if token == "'":
            fail(f"{cell}: postfix negation in {function!r} is not supported")
        if token in ("0", "1"):
            out.append(f"1'b{token}")
        elif operand:
            if token not in names:
                fail(f"{cell}: {token} in {function!r} is not a pin or state")
            out.append(nets[token] if nets else token)
        else:
            out.append({"!": "~", "*": "&", "&": "&", "+": "|", "|": "|", "^": "^"}.get(token, token))
        previous = token
    if nets:
        return " ".join(out)
    return " ".join(out).replace("~ ", "~").replace("( ", "(").replace(" )", ")")


def edge(signal, cell):
    """Event of a clock or enable expression: a pin or its negation."""
    match = re.fullmatch(r"\s*(!?)\s*([A-Za-z_][A-Za-z0-9_]*)\s*", signal)
    if not match:
        fail(f"{cell}: clock {signal!r} is not a pin or its negation")
    return ("negedge " if match.group(1) else "posedge ") + match.group(2), match.group(2)


# =============================================================================
# Verilog modules
# =============================================================================

def cell_module(cell, two_state=False):
    name = cell.args[0]
    if cell.find("statetable"):
        return None, "statetable"
    pins = {}
    for pin in cell.find("pin"):
        for pin_name in pin.args:
            pins[pin_name] = pin
    inputs = [p for p in pins if pins[p].attrs.get("direction") == "input"]
    outputs = [p for p in pins if pins[p].attrs.get("direction") == "output"]
    if not outputs or any(pins[p].attrs.get("direction") not in ("input", "output") for p in pins):
        return None, "pin directions"

    storage = cell.find("ff") + cell.find("latch")
    if len(storage) > 1:
        return None, "more than one state element"
    states = storage[0].args if storage else []

    lines = [f"module {name} ("]
    lines += [f"  {'input ' if p in inputs else 'output'} {p}," for p in pins]
    lines[-1] = lines[-1].rstrip(",")
    lines.append(");")

    if storage:
        # The second state variable is kept only where an output reads it
        read = " ".join(pins[p].attrs.get("function", "") for p in outputs)
        if len(states) > 1 and not re.search(rf"\b{states[1]}\b", read):
            states = states[:1]
        lines += state_lines(storage[0], states, inputs, name, two_state)

    for pin in outputs:
        function = pins[pin].attrs.get("function")
        if function is None:
            return None, f"no function on {pin}"
        if not storage and len(outputs) == 1 and inputs:
            function = factored(Primitive(cell))
        lines.append(f"  assign {pin} = {expression(function, inputs + states, name)};")
    lines.append("endmodule")
    return "\n".join(lines), None


def state_lines(group, states, inputs, cell, two_state=False):
    # The second state variable is the complement of the first except with clear
    # and preset both asserted, where the Liberty value of each is given
    var1, var2 = (states + [None])[:2]
    clear = group.attrs.get("clear")
    preset = group.attrs.get("preset")
    both1 = STATE_VALUE.get(group.attrs.get("clear_preset_var1", "X"))
    both2 = STATE_VALUE.get(group.attrs.get("clear_preset_var2", "X"))
    if both1 is None or both2 is None:
        fail(f"{cell}: clear_preset values other than L, H or X are not supported")

    lines = [f"  reg {var1};"]
    if var2:
        lines.append(f"  reg {var2};")
    if clear:
        lines.append(f"  wire clear = {expression(clear, inputs, cell)};")
    if preset:
        lines.append(f"  wire preset = {expression(preset, inputs, cell)};")

    if group.kind == "ff":
        event, clock = edge(group.attrs["clocked_on"], cell)
        load = expression(group.attrs["next_state"], inputs, cell)
        events = [event] + (["posedge clear"] if clear else []) + (["posedge preset"] if preset else [])
        # A plain pin is read directly, to save a net in every instance
        if load not in inputs:
            lines.append(f"  wire next = {load};")
            load = "next"
        lines.append(f"  always @({' or '.join(events)}) begin")
        # A clock edge to or from X loads only a value that the state already holds
        known_clock = f"{clock} === 1'b{0 if event.startswith('negedge') else 1}"
        update = f"({known_clock}) ? {load} : ({var1} === {load}) ? {var1} : 1'bx"
        if two_state:
            update = load
    else:
        enable = expression(group.attrs["enable"], inputs, cell)
        load = expression(group.attrs["data_in"], inputs, cell)
        lines.append(f"  wire enable = {enable};")
        lines.append(f"  wire next = {load};")
        lines.append("  always @* begin")
        load = "next"

    def assign(value1, value2):
        if var2:
            return [f"{var1} <= {value1};", f"{var2} <= {value2};"]
        return [f"{var1} <= {value1};"]

    # This is the usual form of a flop with asynchronous clear and preset, so
    # releasing one of them while the other stays asserted keeps the state. The
    # primitives follow the Liberty function there, and the netlist ties one of
    # the two high on every such flop.
    known = " && ".join([f"{s} === 1'b0" for s in ("clear", "preset") if group.attrs.get(s)])
    if two_state:
        known = ""
    branches = []
    if clear and preset:
        branches.append((f"clear === 1'b1 && preset === 1'b1", assign(both1, both2)))
    if clear:
        branches.append(("clear === 1'b1", assign("1'b0", "1'b1")))
    if preset:
        branches.append(("preset === 1'b1", assign("1'b1", "1'b0")))
    if group.kind == "ff":
        normal = assign(update, f"~({update})")
    else:
        latch = f"(enable === 1'b1) ? {load} : (enable === 1'b0 || {var1} === {load}) ? {var1} : 1'bx"
        if two_state:
            latch = f"enable ? {load} : {var1}"
        normal = assign(latch, f"~({latch})")
    if known:
        branches.append((known, normal))
        # An unknown clear or preset keeps only a value that every outcome agrees on
        agree = [f"{var1} === {load}"]
        agree += [f"(clear === 1'b0 || {var1} === 1'b0)"] if clear else []
        agree += [f"(preset === 1'b0 || {var1} === 1'b1)"] if preset else []
        unknown = f"({' && '.join(agree)}) ? {var1} : 1'bx"
        fallback = assign(unknown, f"~({unknown})")
    else:
        fallback = normal

    for index, (condition, body) in enumerate(branches):
        keyword = "if" if index == 0 else "end else if"
        lines.append(f"    {keyword} ({condition}) begin")
        lines += [f"      {statement}" for statement in body]
    if branches:
        lines.append("    end else begin")
        lines += [f"      {statement}" for statement in fallback]
        lines.append("    end")
    else:
        lines += [f"    {statement}" for statement in fallback]
    lines.append("  end")
    return lines


# =============================================================================
# User-defined primitives
# =============================================================================

TERNARY = ("0", "1", "x")
EDGES = [(a, b) for a in TERNARY for b in TERNARY if a != b]


def evaluate(text, values):
    """Verilog expression of single bits, evaluated on 0 and 1."""
    code = text.replace("1'b0", "0").replace("1'b1", "1")
    return eval(code, {}, values) & 1  # pylint: disable=eval-used


def completions(values):
    """Every assignment of 0 and 1 to the unknown entries."""
    keys = [k for k, v in values.items() if v == "x"]
    for bits in range(1 << len(keys)):
        done = {k: int(v) for k, v in values.items() if v != "x"}
        done.update({k: (bits >> i) & 1 for i, k in enumerate(keys)})
        yield done


def agree(results):
    results = set(results)
    return str(results.pop()) if len(results) == 1 else "x"


class Primitive:
    """A cell as a table: exact for unknown inputs, because a row gives a known
    output only where every 0 and 1 in place of its unknowns gives that output."""

    def __init__(self, cell):
        self.name = cell.args[0]
        pins = {p: g for g in cell.find("pin") for p in g.args}
        self.inputs = [p for p in pins if pins[p].attrs.get("direction") == "input"]
        outputs = [p for p in pins if pins[p].attrs.get("direction") == "output"]
        if len(outputs) != 1:
            fail(f"{self.name}: a primitive has one output, not {len(outputs)}")
        self.output = outputs[0]
        function = pins[self.output].attrs.get("function", "")
        storage = cell.find("ff") + cell.find("latch")
        if cell.find("statetable") or len(storage) > 1:
            fail(f"{self.name}: cannot be written as a primitive")
        self.storage = storage[0] if storage else None
        if self.storage is None:
            self.function_text = function
            self.function = expression(function, self.inputs, self.name)
            return

        # The primitive's state is the output, either state variable of the cell
        group = self.storage
        names = (group.args + [None])[:2]
        if function.strip() not in names:
            fail(f"{self.name}: output {function!r} is not a state variable")
        self.inverted = function.strip() == names[1]
        key = "clear_preset_var2" if self.inverted else "clear_preset_var1"
        self.both = {"L": 0, "H": 1}.get(group.attrs.get(key, "X"))
        self.clear = self.compile(group.attrs.get("clear"))
        self.preset = self.compile(group.attrs.get("preset"))
        if group.kind == "ff":
            self.load = self.compile(group.attrs["next_state"])
            self.clock = self.compile(group.attrs["clocked_on"])
        else:
            self.load = self.compile(group.attrs["data_in"])
            self.clock = self.compile(group.attrs["enable"])

    def compile(self, text):
        return expression(text, self.inputs, self.name) if text else None

    def next_state(self, before, after, state):
        """One outcome in 0 and 1: input values before and after a change."""
        clear = self.clear and evaluate(self.clear, after)
        preset = self.preset and evaluate(self.preset, after)
        if clear and preset:
            value = self.both
        elif clear or preset:
            value = int(bool(preset) != self.inverted)
        elif self.storage.kind == "ff":
            rising = not evaluate(self.clock, before) and evaluate(self.clock, after)
            load = evaluate(self.load, before) ^ self.inverted
            value = load if rising else state
        else:
            load = evaluate(self.load, after) ^ self.inverted
            value = load if evaluate(self.clock, after) else state
        return "x" if value is None else value

    def rows(self):
        if self.storage is None:
            for levels in product(TERNARY, len(self.inputs)):
                values = dict(zip(self.inputs, levels))
                value = agree(evaluate(self.function, v) for v in completions(values))
                if value != "x":
                    yield " ".join(levels) + f" : {value}"
            return
        for changed, pin in enumerate(self.inputs):
            for edge_from, edge_to in EDGES:
                others = [p for p in self.inputs if p != pin]
                for levels in product(TERNARY, len(others)):
                    for state in TERNARY:
                        yield self.sequential_row(pin, edge_from, edge_to, others, levels, state,
                                                  changed)

    def sequential_row(self, pin, edge_from, edge_to, others, levels, state, changed):
        values = dict(zip(others, levels))
        values[pin] = edge_from
        values["state"] = state
        values["to"] = edge_to
        results = []
        for done in completions(values):
            before = {p: done[p] for p in self.inputs}
            after = dict(before, **{pin: done["to"]})
            results.append(self.next_state(before, after, done["state"]))
        columns = list(levels)
        columns.insert(changed, f"({edge_from}{edge_to})")
        return " ".join(columns) + f" : {state} : {agree(results)}"

    def text(self):
        ports = ", ".join([self.output] + self.inputs)
        lines = [f"primitive {self.name} ({ports});", f"  output {self.output};"]
        if self.storage is not None:
            lines.append(f"  reg {self.output};")
        lines += [f"  input {p};" for p in self.inputs]
        lines.append("  table")
        lines += [f"    {row};" for row in self.rows()]
        lines += ["  endtable", "endprimitive"]
        return "\n".join(lines)


def product(values, count):
    if count == 0:
        yield ()
        return
    for head in values:
        for tail in product(values, count - 1):
            yield (head,) + tail


# =============================================================================
# Cells of a netlist
# =============================================================================

def operand(net):
    # An escaped identifier ends at white space
    net = net.strip()
    return f"{net} " if net.startswith("\\") else net


def rewrite_netlist(path, out, cells, write):
    """Netlist with each instance of the given cells rewritten by write(cell,
    instance, nets). Attributes are dropped and every other line is kept."""
    count = 0
    cell = None
    with open(path, errors="replace") as source, open(out, "w") as target:
        for line in source:
            if cell is not None:
                if line.strip() == ");":
                    target.write(write(cell, instance, nets))
                    count += 1
                    cell = None
                else:
                    match = CONNECTION.match(line)
                    if not match:
                        fail(f"{instance}: cannot read connection {line.strip()!r}")
                    nets[match.group(1)] = match.group(2).strip()
                continue
            stripped = line.lstrip()
            if stripped.startswith("(*") and stripped.rstrip().endswith("*)"):
                continue
            if line.startswith("  ") and line.rstrip().endswith("("):
                match = CELL_TYPE.match(line)
                if match and match.group(1) in cells:
                    cell, nets = match.group(1), {}
                    instance = operand(line.split("(")[0].split(None, 1)[1])
                    continue
            target.write(line)
    return count


def connected(primitive, instance, nets):
    unconnected = [p for p in primitive.inputs if not nets.get(p)]
    if unconnected:
        fail(f"{instance}: input {' '.join(unconnected)} of {primitive.name} is unconnected")
    return {p: operand(nets[p]) for p in primitive.inputs}


def as_primitive(primitive, instance, nets):
    """A cell connected by position, as a primitive must be."""
    inputs = connected(primitive, instance, nets)
    output = nets.get(primitive.output)
    # A cell that drives nothing is left out
    if not output:
        return ""
    # A primitive has at least one input, so a tie cell is a constant
    if not inputs:
        return f"  assign {operand(output)} = {primitive.function};\n"
    ports = [operand(output)] + [inputs[p] for p in primitive.inputs]
    return f"  {primitive.name} {instance} ({', '.join(ports)});\n"


def factored(primitive):
    """The shortest of a few usual forms that has the Liberty function's truth
    table, for example (A1 | A2) & B & C for the sum of products of OA211. Each
    form reads every input once, so it also keeps unknown values exactly."""
    inputs = primitive.inputs
    groups = {}
    for pin in inputs:
        groups.setdefault(pin.rstrip("0123456789"), []).append(pin)
    terms = list(groups.values())
    ands = [" & ".join(t) for t in terms]
    ors = [" | ".join(t) for t in terms]
    candidates = [
        " | ".join(f"({a})" if len(t) > 1 else a for a, t in zip(ands, terms)),
        " & ".join(f"({o})" if len(t) > 1 else o for o, t in zip(ors, terms)),
        " ^ ".join(inputs),
    ]
    candidates += [f"~({c})" for c in candidates]
    rows = [dict(zip(inputs, bits)) for bits in product((0, 1), len(inputs))]
    table = [evaluate(primitive.function, row) for row in rows]
    for candidate in sorted(candidates, key=len):
        if len(candidate) < len(primitive.function) and table == [
                evaluate(candidate, row) for row in rows]:
            return candidate.replace("~", "!").replace("&", "*").replace("|", "+")
    return primitive.function_text


def as_assign(primitive, instance, nets):
    """A combinational cell as an assignment of its function."""
    inputs = connected(primitive, instance, nets)
    output = nets.get(primitive.output)
    if not output:
        return ""
    text = expression(primitive.short, primitive.inputs, primitive.name, inputs)
    return f"  assign {operand(output)} = {text};\n"


IDENTIFIER = re.compile(r"\d*'[bdh][0-9a-fA-FxXzZ]+|[A-Za-z_][A-Za-z0-9_]*")
KEYWORDS = {"reg", "wire", "assign", "always", "posedge", "negedge", "or", "begin", "end",
            "if", "else"}


class InPlace:
    """A storage cell written out where it is instantiated, as a register and
    its always block, so that the netlist has no module instance per flop."""

    def __init__(self, cell):
        text, reason = cell_module(cell, two_state=True)
        if text is None:
            fail(f"{cell.args[0]}: cannot be modelled ({reason})")
        lines = text.splitlines()
        self.name = cell.args[0]
        self.body = lines[lines.index(");") + 1:-1]
        pins = {p: g for g in cell.find("pin") for p in g.args}
        self.inputs = [p for p in pins if pins[p].attrs.get("direction") == "input"]
        self.outputs = [p for p in pins if pins[p].attrs.get("direction") == "output"]

    def text(self, instance, nets):
        inputs = connected(self, instance, nets)
        prefix = instance.strip().lstrip("\\")

        def rename(match):
            word = match.group()
            if word in inputs:
                return inputs[word]
            if word in KEYWORDS or not (word[0].isalpha() or word[0] == "_"):
                return word
            return f"\\{prefix}${word} "

        lines = []
        for line in self.body:
            words = line.split()
            if words[0] == "assign" and words[1] in self.outputs:
                # An output that drives nothing is left out
                if nets.get(words[1]):
                    value = line.split("=", 1)[1]
                    lines.append(f"  assign {operand(nets[words[1]])} ="
                                 + IDENTIFIER.sub(rename, value))
            else:
                lines.append(IDENTIFIER.sub(rename, line))
        return "\n".join(lines) + "\n"


def netlist_cells(path):
    """Instantiated types that the netlist does not define itself."""
    defined, used = set(), set()
    with open(path, errors="replace") as handle:
        for line in handle:
            if line.startswith("module"):
                match = MODULE.match(line)
                if match:
                    defined.add(match.group(1))
            elif line.startswith("  ") and line.rstrip().endswith("("):
                match = CELL_TYPE.match(line)
                if match:
                    used.add(match.group(1))
    return used - defined


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--liberty", nargs="+", required=True, help="standard cell Liberty files")
    parser.add_argument("--netlist", required=True, help="netlist whose cells are modelled")
    parser.add_argument("--macros", nargs="*", default=[],
                        help="macro names that have simulation models of their own")
    parser.add_argument("--modules", help="cells written as modules")
    parser.add_argument("--primitives", help="cells written as user-defined primitives")
    parser.add_argument("--primitive-netlist",
                        help="netlist written with its cells connected by position")
    parser.add_argument("--assign-netlist",
                        help="netlist written with its combinational cells as assignments")
    parser.add_argument("--flops-in-place", action="store_true",
                        help="write the storage cells of --assign-netlist in place, in two"
                        " states, rather than as instances of the cell modules")
    args = parser.parse_args()
    if bool(args.primitives) != bool(args.primitive_netlist):
        fail("--primitives and --primitive-netlist go together")

    used = netlist_cells(args.netlist) - set(args.macros)
    cells = {}
    for path in args.liberty:
        cells.update(read_cells(Path(path), used))
    missing = sorted(used - set(cells))
    if missing:
        fail(f"no Liberty cell or macro model for {' '.join(missing)}")

    banner = "// " + "=" * 77
    if args.modules:
        modules = []
        for name in sorted(cells):
            text, reason = cell_module(cells[name])
            if text is None:
                fail(f"{name}: cannot be modelled ({reason})")
            modules.append(text)
        header = [banner, f"// {Path(args.modules).name} : standard cells as modules", banner, ""]
        Path(args.modules).write_text("\n".join(header) + "\n\n".join(modules) + "\n")
        print(f"cell_models: {len(modules)} cell modules in {args.modules}")

    if args.primitives:
        primitives = {name: Primitive(cells[name]) for name in sorted(cells)}
        header = [banner, f"// {Path(args.primitives).name} : standard cells as primitives",
                  banner, ""]
        Path(args.primitives).write_text(
            "\n".join(header)
            + "\n\n".join(p.text() for p in primitives.values() if p.inputs) + "\n")
        count = rewrite_netlist(args.netlist, args.primitive_netlist, primitives,
                                lambda c, i, n: as_primitive(primitives[c], i, n))
        print(f"cell_models: {len(primitives)} cell primitives in {args.primitives},"
              f" {count} instances in {args.primitive_netlist}")

    if args.assign_netlist:
        primitives = {name: Primitive(cells[name]) for name in sorted(cells)}
        combinational = {n: p for n, p in primitives.items() if p.storage is None}
        for primitive in combinational.values():
            primitive.short = factored(primitive) if primitive.inputs else primitive.function_text
        written = dict(combinational)
        if args.flops_in_place:
            written.update({n: InPlace(cells[n]) for n, p in primitives.items()
                            if p.storage is not None})

        def write(cell, instance, nets):
            if cell in combinational:
                return as_assign(combinational[cell], instance, nets)
            return written[cell].text(instance, nets)
        count = rewrite_netlist(args.netlist, args.assign_netlist, written, write)
        kinds = "cells" if args.flops_in_place else "combinational cells"
        print(f"cell_models: {count} {kinds} as assignments and always blocks in"
              f" {args.assign_netlist}")


if __name__ == "__main__":
    main()
