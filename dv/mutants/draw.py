#!/usr/bin/env python3
"""Draw one-line RTL faults for mutation testing and append them to the table.

The lines are drawn with shuf fed by a seeded byte stream, so a draw is
reproducible from the seed and the source files recorded in the table header.
Existing rows are never changed: a later draw only adds rows.
"""
import argparse
import glob
import hashlib
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
COLUMNS = ["id", "unit", "file", "class", "operator", "old", "new", "test"]

# file prefix, unit, test that should catch a fault in that unit
UNITS = [
    ("imc_host_", "host", "top:random"),
    ("imc_meta_", "meta", "top:random"),
    ("imc_layout", "layout", "layout_s1"),
    ("imc_realloc", "realloc", "top:inflation"),
    ("imc_rmw", "rmw", "top:partial_zero"),
    ("imc_comp", "codec", "codec_s1"),
    ("imc_decomp", "codec", "codec_s1"),
    ("imc_mem_", "mem", "mem_port_s1"),
    ("imc_alloc", "alloc", "alloc_s1"),
    ("imc_capacity", "capacity", "top:commands"),
    ("imc_repack", "repack", "top:repack_command"),
    ("imc_csr", "csr", "top:commands"),
    ("imc_top", "top", "top:smoke"),
]

# operators, in the order they are tried
OPERATORS = [
    "rel_flip",         # < <= > >= replaced by the negated comparison
    "eq_flip",          # == and != swapped
    "logic_swap",       # && and || swapped
    "invert_cond",      # if (c) becomes if (!(c))
    "const_off_by_one", # first plain constant plus one (minus one at its maximum)
    "bit_select",       # constant index [n] becomes [n^1]
    "drop_increment",   # + 1 or - 1 removed
    "arith_swap",       # binary + and - swapped
    "bitwise_swap",     # & and | swapped
    "shift_swap",       # << and >> swapped
    "mux_select",       # select of a ?: inverted
    "stuck_at",         # control assignment tied to '0 ('1 when it already assigns zero)
    "invert_value",     # datapath assignment inverted bitwise, only when nothing else applies
]

CONTROL_WORDS = {
    "valid", "ready", "state", "busy", "count", "cnt", "ptr", "credit", "credits",
    "pending", "full", "empty", "en", "enable", "stall", "hold", "fire", "go", "done",
    "ack", "grant", "gnt", "lock", "locked", "push", "pop", "take", "wait", "retry",
    "hit", "miss", "sel", "select", "owner", "age", "live", "armed", "flush", "open",
    "kill", "drop", "issue", "accept", "advance", "conflict", "last", "pick", "seq",
    "left", "idle", "stop", "avail", "room", "start", "phase", "mode", "we", "ok", "need",
}

DECL_WORDS = (
    "logic", "wire", "reg", "bit", "byte", "int", "integer", "shortint", "longint",
    "real", "localparam", "parameter", "typedef", "genvar", "input", "output", "inout",
    "import", "export", "function", "endfunction", "task", "endtask", "module",
    "endmodule", "package", "endpackage", "struct", "enum", "union", "always_ff",
    "always_comb", "always_latch", "always", "initial", "final", "for", "foreach",
    "case", "casez", "unique", "priority", "endcase", "default", "generate",
    "endgenerate", "else", "begin", "end",
)
KEYWORDS = set(DECL_WORDS) | {"if", "assign", "return"}

COND_HEAD = re.compile(r"^\s*(?:end\s+)?(?:else\s+)?if\s*\(")
RESET_IF = re.compile(r"^\s*(?:end\s+)?(?:else\s+)?if\s*\(\s*!\s*rst_n\s*\)")
INSTANCE = re.compile(r"^\s*(\w+)\b\s*(?:#\s*\(|\w+\s*\()")
LABEL = re.compile(r"^\s*(?:default|[\w']+(?:\s*,\s*[\w']+)*)\s*:(?!:)\s*")
CONDITION = re.compile(r"==|!=|&&|\|\||(?<![<>])[<>]=?(?![<>])|!(?!=)")
CHECKS = re.compile(r"^\s*//\s*checks|\bproperty\b|\bassert\b|\bassume\b|\bcover\b|^\s*a_\w+\s*:")


def depth_scan(text):
    """Return the paren/bracket/brace depth before every character, and the final depth."""
    depths = []
    depth = 0
    for char in text:
        if char in ")]}":
            depth -= 1
        depths.append(depth)
        if char in "([{":
            depth += 1
    return depths, depth


def find_assignment(text):
    """Position and length of the assignment operator at depth 0, or None."""
    depths, _ = depth_scan(text)
    for index, char in enumerate(text):
        if depths[index] != 0:
            continue
        before = text[index - 1] if index else ""
        after = text[index + 1] if index + 1 < len(text) else ""
        if char == "<" and after == "=" and before != "<":
            return index, 2
        if char == "=" and after != "=" and before not in "=!<>":
            if before in "|&^+-":
                return index - 1, 2
            return index, 1
        if char == "?":
            return None
    return None


def statement_region(stripped):
    """Split a statement line into (kind, lhs, region start, region end) or None."""
    match = COND_HEAD.match(stripped)
    if match:
        start = match.end()
        depths, _ = depth_scan(stripped)
        for index in range(start, len(stripped)):
            if stripped[index] == ")" and depths[index] == 0:
                return "cond", "", start, index
        return "cond_open", "", start, len(stripped)
    offset = 0
    if re.match(r"\s*(?:\w+\s*:\s*)?return ", stripped):
        offset = stripped.index("return ") + len("return ")
        end = stripped.rstrip().rstrip(";")
        return "return", "", offset, len(end)
    if stripped.lstrip().startswith("assign "):
        offset = stripped.index("assign ") + len("assign ")
    else:
        label = LABEL.match(stripped)
        if label and not stripped[label.end() - 1:label.end() + 1] == "::":
            offset = label.end()
    body = stripped[offset:]
    found = find_assignment(body)
    if not found:
        return None
    position, size = found
    lhs = body[:position].strip()
    if not re.fullmatch(r"[\w.\[\]:+\-*' {},()]+", lhs) or lhs.split()[0] in KEYWORDS:
        return None
    end = stripped.rstrip()
    if end.endswith(";"):
        kind, end = "assign", end[:-1]
    else:
        kind = "assign_open"
    return kind, lhs, offset + position + size, len(end)


def lhs_is_control(lhs):
    words = re.split(r"[^A-Za-z0-9]+|_", lhs.lower())
    return any(word in CONTROL_WORDS or word.endswith(("valid", "ready")) for word in words)


def tokens(text, start, end):
    """Operator tokens of text[start:end]: position, symbol, bracket level, paren depth."""
    found = []
    depths, _ = depth_scan(text)
    bracket = 0
    index = start
    while index < end:
        if text[index] == "[":
            bracket += 1
        elif text[index] == "]":
            bracket -= 1
        for symbol in ("<<<", ">>>", "<<", ">>", "<=", ">=", "==", "!=", "&&", "||",
                       "+:", "-:", "<", ">", "&", "|", "+", "-", "?"):
            if text.startswith(symbol, index) and index + len(symbol) <= end:
                found.append((index, symbol, bracket, depths[index]))
                index += len(symbol)
                break
        else:
            index += 1
    return found


def operand_before(text, index):
    before = text[:index].rstrip()
    return bool(before) and (before[-1].isalnum() or before[-1] in ")]_'")


def replace(text, index, size, new):
    return text[:index] + new + text[index + size:]


def mutate(line, kind, lhs, start, end, control, enums, arrays):
    """Every applicable fault of a line, as {operator: new line}."""
    result = {}
    ops = tokens(line, start, end)
    relational = {"<": ">=", ">=": "<", ">": "<=", "<=": ">"}
    for index, symbol, bracket, _ in ops:
        if in_cast_width(line, index):
            continue
        if bracket == 0 and symbol in relational and "rel_flip" not in result:
            result["rel_flip"] = replace(line, index, len(symbol), relational[symbol])
        if symbol in ("==", "!=") and "eq_flip" not in result:
            result["eq_flip"] = replace(line, index, 2, "!=" if symbol == "==" else "==")
        if symbol in ("&&", "||") and "logic_swap" not in result:
            result["logic_swap"] = replace(line, index, 2, "||" if symbol == "&&" else "&&")
        if symbol in ("+", "-") and bracket == 0 and operand_before(line, index) \
                and "arith_swap" not in result:
            result["arith_swap"] = replace(line, index, 1, "-" if symbol == "+" else "+")
        if symbol in ("&", "|") and operand_before(line, index) and "bitwise_swap" not in result:
            result["bitwise_swap"] = replace(line, index, 1, "|" if symbol == "&" else "&")
        if symbol in ("<<", ">>") and "shift_swap" not in result:
            result["shift_swap"] = replace(line, index, 2, ">>" if symbol == "<<" else "<<")

    if kind == "cond":
        result["invert_cond"] = line[:start] + "!(" + line[start:end] + ")" + line[end:]

    # constants outside selects, casts and replications
    depths, _ = depth_scan(line)
    for match in re.finditer(r"(?<![\w'$])(\d+)'([sS]?[dDhHbB])([0-9a-fA-F_]+)\b|(?<![\w'$.])(\d+)\b(?!\s*')",
                             line[start:end]):
        index = start + match.start()
        if inside_brackets(line, index) or re.match(r"\s*\{", line[start + match.end():]) \
                or in_cast_width(line, index):
            continue
        if match.group(1):
            width = int(match.group(1))
            base = {"d": 10, "h": 16, "b": 2}[match.group(2)[-1].lower()]
            value = int(match.group(3).replace("_", ""), base)
            value = value + 1 if value + 1 < (1 << width) else value - 1
            text = "%d'd%d" % (width, value)
        else:
            text = str(int(match.group(4)) + 1)
        result["const_off_by_one"] = replace(line, index, len(match.group(0)), text)
        break

    for match in re.finditer(r"(?<=[\w\]])\[(\d+)\]", line[start:end]):
        index = start + match.start()
        result["bit_select"] = replace(line, index, len(match.group(0)),
                                       "[%d]" % (int(match.group(1)) ^ 1))
        break

    match = re.search(r"(?<=[\w\])])\s*[+-]\s*(?:\d+'[dDbBhH])?0*1\b(?!\s*['.])", line[start:end])
    if match and not inside_brackets(line, start + match.start()) \
            and not in_cast_width(line, start + match.start()):
        result["drop_increment"] = replace(line, start + match.start(), len(match.group(0)), "")

    complete = kind in ("cond", "assign", "return")
    question = [op for op in ops if op[1] == "?" and op[3] == 0]
    if complete and kind != "cond" and len(question) == 1:
        index = question[0][0]
        select = line[start:index].strip()
        if select:
            lead = len(line[start:index]) - len(line[start:index].lstrip())
            result["mux_select"] = (line[:start + lead] + "!(" + select + ") "
                                    + line[index:])

    base = re.match(r"\s*(\w+)", lhs).group(1) if lhs and re.match(r"\s*\w", lhs) else ""
    names = set(re.findall(r"\w+", lhs + " " + line[start:end]))
    if kind == "assign" and base and not names & enums:
        rhs = line[start:end].strip()
        if control:
            value = "'1" if re.fullmatch(r"'0|\d*'[bdh]0+", rhs) else "'0"
            if rhs != value:
                result["stuck_at"] = line[:start] + " " + value + line[end:]
        elif not (lhs == base and base in arrays) and not rhs.startswith("'{"):
            result["invert_value"] = line[:start] + " ~(" + rhs + ")" + line[end:]
    return result


def in_cast_width(line, index):
    """True when the constant sits in the width of a cast such as (W + 1)'(x)."""
    depths, _ = depth_scan(line)
    for close in range(index, len(line)):
        if line[close] == ")" and depths[close] < depths[index]:
            return line[close + 1:close + 2] == "'"
    return False


def inside_brackets(line, index):
    level = 0
    for char in line[:index]:
        if char == "[":
            level += 1
        elif char == "]":
            level -= 1
    return level > 0


def file_types(paths):
    """Per file: names of enum type or enum value (any file), and unpacked array names."""
    enum_types = set()
    enum_names = set()
    texts = {}
    for path in paths:
        with open(os.path.join(ROOT, path)) as handle:
            texts[path] = handle.read()
        for match in re.finditer(r"typedef\s+enum\b[^{]*\{([^}]*)\}\s*(\w+)\s*;", texts[path]):
            enum_types.add(match.group(2))
            enum_names.update(re.findall(r"^\s*(\w+)", match.group(1), re.M))
    for text in texts.values():
        for line in text.splitlines():
            words = line.split()
            if words and words[0] in enum_types:
                enum_names.update(re.findall(r"\b(\w+)\s*[,;]", line))
    per_file = {}
    for path, text in texts.items():
        enums = enum_names
        arrays = set()
        for line in text.splitlines():
            words = line.split()
            if words and (words[0] in DECL_WORDS or words[0].endswith("_t")):
                arrays.update(re.findall(r"\s(\w+)\s*(?:\[[^\]]*\]\s*)+[;,]", line))
        per_file[path] = (enums, arrays)
    return per_file


def strip_comment(line):
    return line.split("//", 1)[0].rstrip()


def candidates(path, enums, arrays):
    """Candidate lines of one file: (line number, class, {operator: new line})."""
    with open(os.path.join(ROOT, path)) as handle:
        lines = handle.read().split("\n")
    counts = {}
    for line in lines:
        counts[line] = counts.get(line, 0) + 1
    found = []
    skip_until = None
    in_header = False
    block_depth = 0
    reset_depth = None
    pending = None
    for number, line in enumerate(lines, 1):
        code = strip_comment(line)
        stripped = code.strip()
        if CHECKS.search(line):
            break
        before = block_depth
        block_depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
        if reset_depth is not None:
            if block_depth <= reset_depth:
                reset_depth = None
            if reset_depth is not None or RESET_IF.match(code):
                reset_depth = before if RESET_IF.match(code) else reset_depth
                continue
        if RESET_IF.match(code):
            reset_depth = before
            continue
        if not stripped or stripped.startswith("/*") or stripped.startswith("*"):
            continue
        if stripped.startswith("module "):
            in_header = True
        if in_header:
            if stripped.startswith(");"):
                in_header = False
            continue
        if skip_until:
            if skip_until in stripped:
                skip_until = None
            continue
        first = re.match(r"[\w`$.}{)]+", stripped)
        first = first.group(0) if first else stripped[:1]
        instance = INSTANCE.match(code)
        if instance and instance.group(1) not in KEYWORDS:
            skip_until = ");"
            continue
        if first in DECL_WORDS and first not in ("else", "end", "begin") or first.endswith("_t"):
            if not stripped.endswith(";") and first not in ("always_ff", "always_comb", "for",
                                                            "case", "unique", "priority", "else",
                                                            "begin", "end", "default", "generate",
                                                            "foreach", "always", "casez"):
                skip_until = "}" if "{" in stripped and "}" not in stripped else ";"
            continue
        if stripped.startswith((".", ")", "$", "`")) or "unused" in stripped or "$error" in stripped \
                or "$fatal" in stripped or re.search(r"begin\s*:\s*\w+$", stripped):
            continue
        if "\t" in line or counts[line] != 1:
            pending = pending if pending is not None and not stripped.endswith(";") else None
            continue

        if pending is not None:
            kind, control = "cont", pending
            lhs, start, end = "", len(line) - len(line.lstrip()), len(code.rstrip().rstrip(";"))
            if stripped.endswith(";") or stripped.endswith("begin"):
                pending = None
        else:
            region = statement_region(code)
            if not region:
                continue
            kind, lhs, start, end = region
            control = kind.startswith("cond") or lhs_is_control(lhs) \
                or bool(CONDITION.search(code[start:end])) \
                or bool(re.fullmatch(r"\s*1'b[01]", code[start:end]))
            if kind in ("cond_open", "assign_open"):
                pending = control
        faults = mutate(line, kind, lhs, start, end, control, enums, arrays)
        faults = {name: new for name, new in faults.items() if new != line}
        if faults:
            found.append((number, "control" if control else "datapath", faults))
    return found


def random_source(seed, folder):
    path = os.path.join(folder, "source.bin")
    with open(path, "wb") as handle:
        for counter in range(8192):
            handle.write(hashlib.sha256(("%s/%d" % (seed, counter)).encode()).digest())
    return path


def shuf(items, count, seed, folder):
    listing = os.path.join(folder, "items.txt")
    with open(listing, "w") as handle:
        handle.write("".join(item + "\n" for item in items))
    command = ["shuf", "-n", str(count), "--random-source=" + random_source(seed, folder), listing]
    return subprocess.run(command, check=True, capture_output=True, text=True).stdout.split("\n")[:-1]


def read_table(path):
    header, rows = [], []
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle.read().split("\n"):
                if line.startswith("#"):
                    header.append(line)
                elif line and not line.startswith("id\t"):
                    rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return header, rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=os.path.join(ROOT, "dv/mutants/mutants.tsv"))
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--datapath", type=int, default=15)
    parser.add_argument("--units", default="", help="comma-separated units to draw from")
    parser.add_argument("--list", action="store_true", help="print the candidates only")
    parser.add_argument("--add", action="store_true", help="add a further draw to the table")
    args = parser.parse_args()

    header, rows = read_table(args.table)
    if rows and not args.add and not args.list:
        sys.exit("%s already holds a draw; use --add for a further one" % args.table)
    draw = 1 + sum(1 for line in header if re.match(r"# draw \d+:", line))
    seed = "imc-mutants-draw-%d" % draw
    taken = {(row["file"], row["old"]) for row in rows}

    units = {}
    for path in sorted(glob.glob(os.path.join(ROOT, "rtl/imc_*.sv"))):
        name = os.path.basename(path)
        for prefix, unit, test in UNITS:
            if name.startswith(prefix):
                units["rtl/" + name] = (unit, test)
                break
    if args.units:
        wanted = set(args.units.split(","))
        units = {path: value for path, value in units.items() if value[0] in wanted}
    types = file_types(sorted(units) + ["rtl/imc_pkg.sv"])

    pool = {"control": {}, "datapath": {}}
    texts = {}
    for path in sorted(units):
        with open(os.path.join(ROOT, path)) as handle:
            texts[path] = handle.read().split("\n")
        for number, kind, faults in candidates(path, *types[path]):
            if (path, texts[path][number - 1]) not in taken:
                pool[kind]["%s:%d" % (path, number)] = faults
    if args.list:
        for kind in pool:
            for key, faults in pool[kind].items():
                print(kind, key, " ".join(faults))
        return 0

    drawn = []
    with tempfile.TemporaryDirectory() as folder:
        for kind, count in (("control", args.control), ("datapath", args.datapath)):
            for key in shuf(sorted(pool[kind]), count, seed + "/" + kind, folder):
                path, number = key.rsplit(":", 1)
                old = texts[path][int(number) - 1]
                faults = pool[kind][key]
                names = [name for name in OPERATORS if name in faults]
                if len(names) > 1 and "invert_value" in names:
                    names.remove("invert_value")
                operator = shuf(names, 1, seed + "/" + old, folder)[0]
                drawn.append((path, kind, operator, old, faults[operator]))

    # ids are never reused, so a draw continues after the highest id ever given
    given = [int(row["id"][1:]) for row in rows]
    given += [int(number) for line in header
              for number in re.findall(r"^# draw \d+: .*rows \d+-(\d+)", line)]
    first = max(given, default=0) + 1
    if not header:
        header = [
            "# Deliberate test bugs: every row is a one-line fault planted in the RTL to check",
            "# that the named test catches it. A fault is applied by run.py to a copy of the",
            "# tree in the build folder, never to the product. Rows are added by draw.py and",
            "# leave only when the mutant does not build or its line is gone.",
        ]
    shuf_version = subprocess.run(["shuf", "--version"], capture_output=True,
                                  text=True).stdout.split("\n")[0]
    header.append("# draw %d: seed %s, rows %d-%d, %s" % (draw, seed, first,
                                                           first + len(drawn) - 1, shuf_version))
    for path in sorted(units):
        digest = hashlib.sha256("\n".join(texts[path]).encode()).hexdigest()[:16]
        header.append("# draw %d source %s %s" % (draw, path, digest))
    for offset, (path, kind, operator, old, new) in enumerate(drawn):
        unit, test = units[path]
        rows.append({"id": "m%02d" % (first + offset), "unit": unit, "file": path,
                     "class": kind, "operator": operator, "old": old, "new": new, "test": test})

    with open(args.table, "w") as handle:
        handle.write("\n".join(header) + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
    print("draw %d: %d rows added to %s" % (draw, len(drawn), args.table))
    return 0


if __name__ == "__main__":
    sys.exit(main())
