#!/usr/bin/env python3
"""Check that every instance of a unit in the top has the parameters the unit has alone."""
import argparse
import json
import re
import shutil
import subprocess
import sys
import tempfile
import traceback
from pathlib import Path

SLANG_TIMEOUT_S = 600

# slang names a type by the address of its symbol and its lexical path,
# "94289571827488 imc_pkg::dec_enc_e" or "94381908414656 imc_host_port.op_t"
REFERENCE = re.compile(r"^(\d+) (\S+)$")
REFERENCE_IN_TYPE = re.compile(
    r"(?<![\w$'])(\d{6,}) ((?:[A-Za-z_]\w*(?:\[\d+\])*(?:::|\.))*[A-Za-z_]\w*)")
# the generated names of anonymous structs, unions and enums (imc_pkg::s$4)
ANONYMOUS_NAME = re.compile(r"\}(?:[A-Za-z_]\w*(?:\[\d+\])*(?:::|\.))*[A-Za-z_]\w*\$\d+")
SIZED_LITERAL = re.compile(r"^(-?)(\d+)'(s?)([bodh])([0-9a-fA-F_]+)$")

TYPE_SYMBOLS = ("TypeAlias", "TypeParameter", "EnumType")
MAX_DEPTH = 64


class Undecided(Exception):
    pass


class Scope:
    def __init__(self, node, lexical, parent):
        self.node = node
        self.lexical = lexical
        self.parent = parent
        self._types = None

    def types(self):
        if self._types is None:
            self._types = {}
            for member in self.node.get("members", []):
                if isinstance(member, dict) and member.get("kind") in TYPE_SYMBOLS:
                    self._types.setdefault(member.get("name"), member)
        return self._types

    def chain(self):
        scope = self
        while scope is not None:
            yield scope
            scope = scope.parent


def elaborate(top, file_list, units):
    slang = shutil.which("slang")
    if slang is None:
        raise Undecided("slang is not on PATH")
    if not Path(file_list).is_file():
        raise Undecided(f"no file list {file_list}")
    with tempfile.TemporaryDirectory(prefix="unit_params.") as folder:
        dump = Path(folder) / "ast.json"
        command = [slang, "-q", "--top", top]
        for unit in units:
            command += ["--top", unit]
        command += ["-f", file_list, "--ast-json", str(dump)]
        try:
            result = subprocess.run(command, capture_output=True, text=True,
                                    timeout=SLANG_TIMEOUT_S)
        except subprocess.TimeoutExpired:
            raise Undecided(f"slang did not finish in {SLANG_TIMEOUT_S} s")
        if result.returncode != 0:
            output = (result.stdout + result.stderr).strip().splitlines()
            raise Undecided(f"slang exited with {result.returncode}:\n" + "\n".join(output[-30:]))
        try:
            with open(dump) as handle:
                return json.load(handle)
        except (OSError, ValueError) as error:
            raise Undecided(f"cannot read the output of slang: {error}")


class Design:
    def __init__(self, tree):
        try:
            self.root = tree["design"]
            if self.root.get("kind") != "Root":
                raise KeyError("kind")
        except (KeyError, TypeError, AttributeError):
            raise Undecided("the output of slang has no design root")
        self.symbols = {}
        self.home = {}
        self.named = {}
        self._index()
        self._canonical = {}

    # every symbol by address, and every type symbol with the scope it was written in
    def _index(self):
        stack = [(self.root, None, None)]
        while stack:
            node, scope, label = stack.pop()
            if isinstance(node, list):
                stack.extend((item, scope, None) for item in node)
                continue
            if not isinstance(node, dict):
                continue
            kind = node.get("kind")
            if "addr" in node:
                self.symbols.setdefault(node["addr"], node)
            if kind in TYPE_SYMBOLS and scope is not None:
                self.home.setdefault(id(node), scope)
                self.named.setdefault((scope.lexical, node.get("name")), []).append((node, scope))
            if kind == "InstanceBody":
                scope = Scope(node, node.get("name", ""), scope)
            elif kind == "Package":
                scope = Scope(node, node.get("name", "") + "::", scope)
            elif kind == "GenerateBlock":
                if node.get("isUninstantiated"):
                    continue
                label = label or node.get("name") or f"genblk{node.get('constructIndex', '')}"
                scope = Scope(node, f"{scope.lexical}.{label}" if scope else label, scope)
            elif kind == "GenerateBlockArray":
                for position, block in enumerate(self._iterations(node)):
                    index = self._loop_index(node, block, position)
                    stack.append((block, scope, f"{node.get('name', '')}[{index}]"))
                continue
            for value in node.values():
                if isinstance(value, (dict, list)):
                    stack.append((value, scope, None))

    def body(self, instance):
        body = instance.get("body")
        if isinstance(body, str):
            match = REFERENCE.match(body)
            body = self.symbols.get(int(match.group(1))) if match else None
        if not isinstance(body, dict) or body.get("kind") != "InstanceBody":
            raise Undecided(f"instance {instance.get('name')} has no body that can be read")
        return body

    @staticmethod
    def definition(body):
        match = REFERENCE.match(str(body.get("definition", "")))
        if not match:
            raise Undecided(f"body {body.get('name')} names no definition")
        return match.group(2)

    def tops(self):
        found = {}
        for member in self.root.get("members", []):
            if isinstance(member, dict) and member.get("kind") == "Instance":
                body = self.body(member)
                found[member["name"]] = Scope(body, body.get("name", ""), None)
        return found

    # every instance below the top whose module is one of units, with its path
    def instances(self, top, units):
        found = {unit: [] for unit in units}
        stack = [(top, top.lexical)]

        def enter(instance, scope, path):
            body = self.body(instance)
            child = Scope(body, body.get("name", ""), scope)
            module = self.definition(body)
            if module in found:
                found[module].append((path, child))
            stack.append((child, path))

        while stack:
            scope, path = stack.pop()
            for member in scope.node.get("members", []):
                if not isinstance(member, dict):
                    continue
                kind = member.get("kind")
                name = member.get("name", "")
                if kind == "Instance":
                    enter(member, scope, f"{path}.{name}")
                elif kind == "InstanceArray":
                    elements = [element for element in member.get("members", [])
                                if isinstance(element, dict) and element.get("kind") == "Instance"]
                    for position, element in enumerate(elements):
                        enter(element, scope, f"{path}.{name}[{position}]")
                elif kind == "GenerateBlock" and not member.get("isUninstantiated"):
                    label = name or f"genblk{member.get('constructIndex', '')}"
                    stack.append((Scope(member, f"{scope.lexical}.{label}", scope), f"{path}.{label}"))
                elif kind == "GenerateBlockArray":
                    for position, block in enumerate(self._iterations(member)):
                        label = f"{name}[{self._loop_index(member, block, position)}]"
                        stack.append((Scope(block, f"{scope.lexical}.{label}", scope), f"{path}.{label}"))
        for unit in found:
            found[unit].sort(key=lambda item: item[0])
        return found

    @staticmethod
    def _iterations(array):
        for block in array.get("members", []):
            if isinstance(block, dict) and block.get("kind") == "GenerateBlock" \
                    and not block.get("isUninstantiated"):
                yield block

    @staticmethod
    def _loop_index(array, block, position):
        loop = REFERENCE.match(str(array.get("loopVariable", "")))
        if loop:
            for member in block.get("members", []):
                if isinstance(member, dict) and member.get("kind") == "Parameter" \
                        and member.get("name") == loop.group(2) and "value" in member:
                    value = member["value"]
                    literal = SIZED_LITERAL.match(value)
                    return str(literal_int(literal)) if literal else value
        return str(position)

    # the structure of a type written in scope, with every named type expanded
    def canonical_type(self, text, scope, depth=0):
        if depth > MAX_DEPTH:
            raise Undecided(f"type {text} nests deeper than {MAX_DEPTH} levels")

        def expand(match):
            symbol, home = self.resolve(match.group(1), match.group(2), scope)
            return "(" + self.canonical_symbol(symbol, home, depth + 1) + ")"

        return ANONYMOUS_NAME.sub("}", REFERENCE_IN_TYPE.sub(expand, text))

    def canonical_symbol(self, symbol, scope, depth):
        key = (id(symbol), scope)
        if key in self._canonical:
            return self._canonical[key]
        kind = symbol.get("kind")
        if kind == "TypeAlias":
            text = self.canonical_type(self._text(symbol, "target"), scope, depth)
        elif kind == "TypeParameter":
            text = self.canonical_type(self._text(symbol, "type"), scope, depth)
        elif kind == "EnumType":
            values = []
            for member in symbol.get("members", []):
                if member.get("kind") == "EnumValue":
                    if "value" not in member:
                        raise Undecided(f"enum {symbol.get('name')} has a value slang did not give")
                    values.append(f"{member['name']}={member['value']}")
            base = self.canonical_type(self._text(symbol, "baseType"), scope, depth)
            text = f"enum {base}{{{','.join(values)}}}"
        else:
            raise Undecided(f"cannot compare a type that is a {kind}")
        self._canonical[key] = text
        return text

    @staticmethod
    def _text(symbol, key):
        value = symbol.get(key)
        if not isinstance(value, str):
            raise Undecided(f"{symbol.get('kind')} {symbol.get('name')} has no {key} that can be read")
        return value

    # a named type: by its address where slang wrote the symbol out, otherwise
    # by its lexical path, looked up from the scope it was written in
    def resolve(self, address, name, scope):
        symbol = self.symbols.get(int(address))
        if symbol is not None and symbol.get("kind") in TYPE_SYMBOLS:
            home = self.home.get(id(symbol))
            if home is None:
                raise Undecided(f"the type {name} lies outside every scope")
            return symbol, home

        cut = max(name.rfind("."), name.rfind("::"))
        if name.startswith("::", cut):
            prefix, short = name[:cut + 2], name[cut + 2:]
        else:
            prefix, short = name[:max(cut, 0)], name[cut + 1:]
        for candidate in scope.chain():
            if candidate.lexical == prefix:
                symbol = candidate.types().get(short)
                if symbol is not None:
                    return symbol, candidate
                break

        # a cached body can name a type of the instance it was first built for,
        # which is then taken where every scope of that name gives one structure
        candidates = self.named.get((prefix, short), [])
        if not candidates:
            raise Undecided(f"cannot find the type {name}")
        texts = {self.canonical_symbol(symbol, home, 0) for symbol, home in candidates}
        if len(texts) != 1:
            raise Undecided(f"the type {name} stands for {len(texts)} different types")
        return candidates[0]

    def parameters(self, scope):
        found = {}
        for member in scope.node.get("members", []):
            if not isinstance(member, dict):
                continue
            kind = member.get("kind")
            name = member.get("name")
            if kind in ("Parameter", "TypeParameter") and "isLocal" not in member:
                raise Undecided(f"{scope.lexical} parameter {name} is neither local nor overridable")
            if member.get("isLocal", True):
                continue
            if kind == "Parameter":
                if "value" not in member:
                    raise Undecided(f"{scope.lexical} parameter {name} has no value")
                found[name] = Value(member["value"], self._value_type(member, scope))
            elif kind == "TypeParameter":
                text = self._text(member, "type")
                found[name] = Type(self.canonical_type(text, scope), self.type_name(text, scope))
        return found

    def _value_type(self, member, scope):
        text = member.get("type")
        return self.canonical_type(text, scope) if isinstance(text, str) else ""

    # the name a reader knows a type by, through the type parameters that pass it on
    def type_name(self, text, scope, depth=0):
        if depth > MAX_DEPTH:
            raise Undecided(f"type {text} nests deeper than {MAX_DEPTH} levels")

        def name(match):
            symbol, home = self.resolve(match.group(1), match.group(2), scope)
            if symbol.get("kind") == "TypeParameter":
                return self.type_name(self._text(symbol, "type"), home, depth + 1)
            return match.group(2)

        return REFERENCE_IN_TYPE.sub(name, text)


class Value:
    def __init__(self, value, structure):
        self.key = value
        self.shown = value
        self.structure = structure

    def show(self, other):
        first = SIZED_LITERAL.match(self.shown)
        second = SIZED_LITERAL.match(other.shown)
        if not (first and second) or first.group(2) != second.group(2) \
                or first.group(3) != second.group(3) or self.structure != other.structure:
            return self.shown, other.shown
        fields = struct_fields(self.structure)
        if fields and sum(width for _, width in fields) == int(first.group(2)):
            mine = unpack(literal_int(first), fields)
            theirs = unpack(literal_int(second), fields)
            changed = [name for name, _ in fields if mine[name] != theirs[name]]
            if not changed:
                return self.shown, other.shown
            return ("'{" + ", ".join(f"{name}: {mine[name]}" for name in changed) + "}",
                    "'{" + ", ".join(f"{name}: {theirs[name]}" for name in changed) + "}")
        if int(first.group(2)) <= 64:
            return str(literal_int(first)), str(literal_int(second))
        return self.shown, other.shown


class Type:
    def __init__(self, structure, name):
        self.key = structure
        self.shown = name
        self.structure = structure

    def show(self, other):
        if self.shown == other.shown:
            return self.structure, other.structure
        return self.shown, other.shown


def literal_int(match):
    sign, _, _, base, digits = match.groups()
    value = int(digits.replace("_", ""), {"b": 2, "o": 8, "d": 10, "h": 16}[base])
    return -value if sign else value


BASE_WIDTHS = {"bit": 1, "logic": 1, "reg": 1, "byte": 8, "shortint": 16, "int": 32,
               "integer": 32, "longint": 64}
PACKED_TYPE = re.compile(r"^(\w+)(?: (?:un)?signed)?((?:\[\d+:\d+\])*)$")
RANGE = re.compile(r"\[(\d+):(\d+)\]")


def type_width(text):
    text = text.strip()
    while text.startswith("(") and text.endswith(")"):
        text = text[1:-1]
    if text.startswith("enum "):
        return type_width(text[5:text.index("{")])
    fields = struct_fields(text)
    if fields is not None:
        return sum(width for _, width in fields)
    match = PACKED_TYPE.match(text)
    if not match or match.group(1) not in BASE_WIDTHS:
        return None
    width = BASE_WIDTHS[match.group(1)]
    for high, low in RANGE.findall(match.group(2)):
        width *= abs(int(high) - int(low)) + 1
    return width


# the fields of a packed struct, most significant first, with their widths
def struct_fields(text):
    text = text.strip()
    while text.startswith("(") and text.endswith(")"):
        text = text[1:-1]
    if not (text.startswith("struct packed{") and text.endswith("}")):
        return None
    fields = []
    depth = 0
    start = len("struct packed{")
    for position in range(start, len(text) - 1):
        character = text[position]
        depth += character in "({"
        depth -= character in ")}"
        if character == ";" and depth == 0:
            declaration = text[start:position]
            start = position + 1
            field_type, _, name = declaration.rpartition(" ")
            width = type_width(field_type)
            if width is None:
                return None
            fields.append((name, width))
    return fields or None


def unpack(value, fields):
    values = {}
    shift = sum(width for _, width in fields)
    for name, width in fields:
        shift -= width
        values[name] = (value >> shift) & ((1 << width) - 1)
    return values


def compare(design, unit, default_scope, instances):
    defaults = design.parameters(default_scope)
    differences = []
    for path, scope in instances:
        given = design.parameters(scope)
        if set(given) != set(defaults):
            raise Undecided(f"{unit} {path} has parameters {sorted(given)}, "
                            f"the unit alone {sorted(defaults)}")
        for name in sorted(defaults):
            if type(given[name]) is not type(defaults[name]):
                raise Undecided(f"{unit} {path} {name} is a value in one and a type in the other")
            if given[name].key == defaults[name].key:
                continue
            shown, default_shown = given[name].show(defaults[name])
            differences.append(f"{unit} {path} {name}: instance {shown}, default {default_shown}")
    return differences, len(defaults)


EPILOG = """\
The top and every UNIT are elaborated together by slang. Each overridable
parameter of every instance of UNIT under the top is compared with the
default of UNIT elaborated alone, a value parameter by its value and a type
parameter by the structure of the type it resolves to. Exit status 0 means
that all agree (a line for each unit), 1 that some differ (a line for each
difference, UNIT INSTANCE_PATH PARAM: instance VALUE, default VALUE), and 2
that the check cannot decide, because slang is missing or fails, a unit has
no instance under the top, or a parameter cannot be read or compared.
"""


def main():
    parser = argparse.ArgumentParser(description=__doc__, epilog=EPILOG)
    parser.add_argument("--top", default="imc_top")
    parser.add_argument("-f", dest="file_list", default="rtl/imc.f")
    parser.add_argument("units", nargs="+", metavar="UNIT")
    args = parser.parse_args()
    units = list(dict.fromkeys(args.units))

    try:
        if args.top in units:
            raise Undecided(f"{args.top} is the top, not a unit under it")
        design = Design(elaborate(args.top, args.file_list, units))
        tops = design.tops()
        if args.top not in tops:
            raise Undecided(f"slang elaborated no {args.top}")
        found = design.instances(tops[args.top], units)
        passed = []
        differences = []
        for unit in units:
            if unit not in tops:
                raise Undecided(f"slang elaborated no {unit} on its own")
            if not found[unit]:
                raise Undecided(f"no instance of {unit} under {args.top}")
            unit_differences, count = compare(design, unit, tops[unit], found[unit])
            differences += unit_differences
            instances = len(found[unit])
            passed.append(f"{unit}: {instances} instance{'s' if instances != 1 else ''}, "
                          f"{count} parameter{'s' if count != 1 else ''} equal to the defaults")
    except Undecided as error:
        print(f"unit_params: {error}", file=sys.stderr)
        return 2

    if differences:
        print("\n".join(differences))
        return 1
    print("\n".join(passed))
    return 0


if __name__ == "__main__":
    # a fault of the check itself must not pass for a difference (exit 1)
    try:
        sys.exit(main())
    except Exception:
        traceback.print_exc()
        sys.exit(2)
