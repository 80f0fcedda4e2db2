#!/usr/bin/env python3
# Mutant line draw

import argparse
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "mutants"
TABLE = HERE / "table.tsv"
OPERATORS = HERE / "operators.txt"

UNITS = ["lkfe", "walk", "pool", "nhop", "cmd", "build", "alloc"]
PER_CLASS = 15

# The ACL units joined after the route units had their 30 rows, so each one
# gets a share of its own on top of them.
ACL_UNITS = ["acl", "aclupd", "cnt"]
UNIT_SHARE = 3

# The RAM wrappers are caught by the RAM test, and their lines are shuffled
# apart from those of the other units, so that the earlier draws stay as
# they were. Half of their share is control.
WRAPPER_UNITS = ["prim"]
WRAPPER_SHARE = 6

# The FIFO and the skid buffer in rtl/prim have a unit test of their own and
# draw as the unit buffer, shuffled apart from the wrappers for the same
# reason. Half of their share is control too.
BUFFER_UNITS = ["buffer"]
BUFFER_SHARE = 6
BUFFER_FILES = ["gr_fifo.sv", "gr_skid.sv"]

RANDOM_SOURCE = "grenoble-fib-mutants"
COLUMNS = ["id", "file", "line", "old", "new", "operator", "class", "test", "run", "status"]

HEADER = """\
# Mutation table of Grenoble-FIB
#
# Every row is a deliberate test bug. The mutant runner applies it only to a
# copy of the RTL under build/mutants, never to the product sources.
# A row stays in the table once drawn. Its status is active, waived with the
# equivalence argument, or gone with the reason (line gone, does not build).
# The test column names the unit test that caught the row, and so its CI step
# (mutants-<test>). The run column names the test that the step runs the row
# against, which starts as the catching test and may be a shorter test that
# has been seen to kill the row.
"""

TOKEN = re.compile(
    r"(?P<space>\s+)"
    r"|(?P<string>\"[^\"]*\")"
    r"|(?P<number>\d+'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|'[sS]?[bBoOdDhH][0-9a-fA-F_]+|'[01xzXZ]|\d[\d_]*)"
    r"|(?P<ident>[A-Za-z_$][\w$]*(?:::[A-Za-z_]\w*)?)"
    r"|(?P<op><<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|\+:|-:|\+\+|--|->|~&|~\||~\^|\^~|::|'\(|.)"
)

SKIP = re.compile(
    r"^(module|endmodule|import|input|output|inout|logic|wire|reg|bit|byte|int|integer|"
    r"localparam|parameter|typedef|genvar|function|endfunction|task|endtask|package|"
    r"interface|for|`)\b|\$(display|error|fatal|warning|info)|\b(assert|assume|cover|property)\b"
)
CONTROL_NAME = re.compile(
    r"state|valid|ready|(^|_)(en|we|re|ok|go)$|done|busy|stall|count|cnt|credit|full|empty|"
    r"req|grant|ack|start|pending|hold|abort|err|fire|last|first|idle|ptr|timer|irq|admit|"
    r"accept|retry|wait|flush"
)
ENABLE_NAME = re.compile(r"(^|_)(en|we|re|req|start|go|admit|fire)$|valid|ready")
CONDITION = re.compile(r"^(if|else|case|unique)\b")


def tokenize(code):
    """Return tokens as dictionaries with kind, text, span and nesting depths."""
    tokens = []
    nest = 0
    bracket = 0
    for match in TOKEN.finditer(code):
        kind = match.lastgroup
        text = match.group()
        if kind == "space":
            continue
        if text in ")]}":
            nest -= 1
            bracket -= text == "]"
        tokens.append({"kind": kind, "text": text, "start": match.start(), "end": match.end(),
                       "nest": nest, "bracket": bracket})
        if text in "([{" or text == "'(":
            nest += 1
            bracket += text == "["
    return tokens


def assignment(tokens):
    """Index of the top-level = or <= of a statement, or None."""
    for index, token in enumerate(tokens):
        if token["nest"] == 0 and token["text"] in ("=", "<="):
            return index
    return None


def lhs_name(tokens):
    index = assignment(tokens)
    if index is not None:
        names = [t["text"] for t in tokens[:index]
                 if t["kind"] == "ident" and t["nest"] == 0 and t["text"] != "assign"]
        return names[-1].lower() if names else ""
    if tokens and tokens[0]["text"] == "." and len(tokens) > 1:
        return tokens[1]["text"].lower()
    return ""


def operand_before(tokens, index):
    return index > 0 and (tokens[index - 1]["kind"] in ("ident", "number")
                          or tokens[index - 1]["text"] in ")]}")


def in_cast_width(tokens, index):
    """True if the token sits in the width of a cast such as (W + 1)'(value)."""
    depth = tokens[index]["nest"]
    for inner in range(index + 1, len(tokens) - 1):
        if tokens[inner]["nest"] < depth:
            return tokens[inner]["text"] == ")" and tokens[inner + 1]["text"] == "'("
    return False


def replace(code, token, text):
    return code[:token["start"]] + text + code[token["end"]:]


# Operators

def op_eq_ne(code, tokens):
    for token in tokens:
        if token["text"] in ("==", "!="):
            return replace(code, token, "!=" if token["text"] == "==" else "==")
    return None


def op_lt_le(code, tokens):
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    skip = assignment(tokens)
    for index, token in enumerate(tokens):
        if token["text"] in swap and index != skip:
            return replace(code, token, swap[token["text"]])
    return None


def op_and_or(code, tokens):
    for token in tokens:
        if token["text"] in ("&&", "||"):
            return replace(code, token, "||" if token["text"] == "&&" else "&&")
    return None


def op_drop_not(code, tokens):
    for token in tokens:
        if token["text"] in ("!", "~"):
            return replace(code, token, "")
    return None


def op_ternary_swap(code, tokens):
    for index, token in enumerate(tokens):
        if token["text"] != "?":
            continue
        depth = token["nest"]
        colon = None
        pending = 0
        for inner in range(index + 1, len(tokens)):
            if tokens[inner]["nest"] != depth:
                continue
            if tokens[inner]["text"] == "?":
                pending += 1
            elif tokens[inner]["text"] == ":":
                if pending == 0:
                    colon = inner
                    break
                pending -= 1
        if colon is None:
            return None
        end = None
        for inner in range(colon + 1, len(tokens)):
            if tokens[inner]["nest"] < depth or (tokens[inner]["nest"] == depth
                                                 and tokens[inner]["text"] in ",;"):
                end = inner
                break
        if end is None:
            return None
        first = code[tokens[index + 1]["start"]:tokens[colon]["start"]].strip()
        second = code[tokens[colon + 1]["start"]:tokens[end]["start"]].strip()
        wrap = lambda arm: f"({arm})" if "?" in arm else arm
        return (code[:token["end"]] + " " + wrap(second) + " : " + wrap(first)
                + code[tokens[end]["start"]:])
    return None


def op_add_sub(code, tokens):
    for index, token in enumerate(tokens):
        if (token["text"] in "+-" and token["bracket"] == 0 and operand_before(tokens, index)
                and not in_cast_width(tokens, index)):
            return replace(code, token, "-" if token["text"] == "+" else "+")
    return None


def op_enable_stuck(code, tokens):
    # Port connections are left alone, because an output port cannot take a constant
    if not ENABLE_NAME.search(lhs_name(tokens)):
        return None
    index = assignment(tokens)
    if index is not None:
        rhs = code[tokens[index]["end"]:].strip().rstrip(";").strip()
        if not rhs or tokens[-1]["text"] != ";" or re.fullmatch(r"'[01]|\d+'[bdh][0-9a-fA-F]+", rhs):
            return None
        return code[:tokens[index]["end"]] + " '0;"
    return None


def op_bit_and_or(code, tokens):
    for index, token in enumerate(tokens):
        if token["text"] in "&|" and token["bracket"] == 0 and operand_before(tokens, index):
            return replace(code, token, "|" if token["text"] == "&" else "&")
    return None


def op_shift_dir(code, tokens):
    for token in tokens:
        if token["text"] in ("<<", ">>"):
            return replace(code, token, ">>" if token["text"] == "<<" else "<<")
    return None


def op_const_off_by_one(code, tokens):
    for index, token in enumerate(tokens):
        if token["kind"] != "number" or token["bracket"] != 0 or in_cast_width(tokens, index):
            continue
        if index + 1 < len(tokens) and tokens[index + 1]["text"] == "'(":
            continue
        text = token["text"].replace("_", "")
        sized = re.fullmatch(r"(\d+)'([sS]?)([bBoOdDhH])([0-9a-fA-F]+)", text)
        if sized:
            width, signed, base, digits = sized.groups()
            radix = {"b": 2, "o": 8, "d": 10, "h": 16}[base.lower()]
            value = (int(digits, radix) + 1) % (1 << int(width))
            fmt = {2: "b", 8: "o", 10: "d", 16: "x"}[radix]
            return replace(code, token, f"{width}'{signed}{base}{value:{fmt}}")
        if re.fullmatch(r"\d+", text):
            return replace(code, token, str(int(text) + 1))
    return None


def load_operators():
    names = []
    for line in OPERATORS.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            names.append(line.split("\t")[0])
    return [(name, globals()["op_" + name]) for name in names]


def unit_of(file):
    path = pathlib.PurePath(file)
    if path.parts[1] == "acl" and path.name.startswith("gr_aclupd"):
        return "aclupd"
    if path.parts[1] == "prim" and path.name in BUFFER_FILES:
        return "buffer"
    return path.parts[1]


def unit_sources(unit):
    if unit == "prim":
        return sorted((ROOT / "rtl" / "prim").glob("gr_ram_*.sv"))
    if unit == "buffer":
        return [ROOT / "rtl" / "prim" / name for name in BUFFER_FILES]
    if unit == "aclupd":
        return sorted((ROOT / "rtl" / "acl").glob("gr_aclupd*.sv"))
    paths = sorted((ROOT / "rtl" / unit).glob("*.sv"))
    if unit == "acl":
        paths = [path for path in paths if not path.name.startswith("gr_aclupd")]
    return paths


def catching_test(path):
    unit = unit_of(path)
    if unit in ACL_UNITS:
        return unit
    if unit == "prim":
        return "ram"
    if unit == "buffer":
        return "prim"
    if unit == "lkfe":
        return "lookup/tb_gr_lkfe"
    if unit == "pool":
        return "lookup/tb_gr_pool"
    if unit == "nhop":
        return "nhop_upd" if path.name.startswith("gr_nhop_upd") else "lookup/tb_gr_nhop"
    return unit


def classify(code, tokens):
    compare = any(t["text"] in ("&&", "||", "==", "!=", "<", ">", ">=", "!") for t in tokens)
    compare |= any(t["text"] == "<=" for i, t in enumerate(tokens) if i != assignment(tokens))
    if CONDITION.match(code) or compare:
        return "control"

    # Treat enables and one-bit flags as control
    index = assignment(tokens)
    rhs = [t["text"] for t in tokens[index + 1:] if t["bracket"] == 0] if index is not None else []
    name = lhs_name(tokens)
    if rhs in (["1'b0", ";"], ["1'b1", ";"]) or ENABLE_NAME.search(name):
        return "control"

    # Count by one, or mix bits
    step = any(rhs[i] in "+-" and rhs[i + 1] in ("1", "1'b1") for i in range(len(rhs) - 1))
    if step and name in [text.lower() for text in rhs]:
        return "control"
    if any(text in ("^", "{", "<<", ">>", "*") for text in rhs):
        return "datapath"
    return "control" if CONTROL_NAME.search(name) else "datapath"


def candidates(operators, units):
    """Yield every line of the units that some operator can mutate, with its class and fault."""
    for unit in units:
        for path in unit_sources(unit):
            relative = path.relative_to(ROOT)
            in_comment = False
            for number, line in enumerate(path.read_text().splitlines(), start=1):
                code = re.sub(r"/\*.*?\*/", "", line)
                if in_comment:
                    if "*/" not in code:
                        continue
                    code = code.split("*/", 1)[1]
                    in_comment = False
                if "/*" in code:
                    code, in_comment = code.split("/*", 1)[0], True
                code = code.split("//", 1)[0].strip()
                if not code or "\t" in line or SKIP.search(code):
                    continue
                tokens = tokenize(code)
                for name, operator in operators:
                    mutated = operator(code, tokens)
                    if mutated and mutated != code:
                        old = line.strip()
                        new = old.replace(code, mutated, 1)
                        yield {"file": str(relative), "line": str(number), "old": old, "new": new,
                               "operator": name, "class": classify(code, tokens),
                               "test": catching_test(relative), "run": catching_test(relative),
                               "unit": unit}
                        break


def shuffle(rows):
    """Shuffle with shuf and a fixed, named random source."""
    text = "".join(f"{index}\n" for index in range(len(rows)))
    order = subprocess.run(["bash", "-c", f"shuf --random-source=<(yes {RANDOM_SOURCE})"],
                           input=text, capture_output=True, text=True, check=True).stdout
    return [rows[int(index)] for index in order.split()]


def read_table():
    rows = []
    if TABLE.exists():
        for line in TABLE.read_text().splitlines():
            if line.startswith("#") or line.startswith("id\t") or not line.strip():
                continue
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def is_active(row):
    return not row["status"].startswith("gone")


def main():
    parser = argparse.ArgumentParser(description="Draw mutant lines into the mutation table")
    parser.add_argument("units", nargs="*", help="draw only for these units (default every unit)")
    arguments = parser.parse_args()
    known = UNITS + ACL_UNITS + WRAPPER_UNITS + BUFFER_UNITS
    unknown = [unit for unit in arguments.units if unit not in known]
    if unknown:
        print(f"draw: unknown units {' '.join(unknown)}, known are {' '.join(known)}")
        return 1
    wanted = arguments.units or known

    operators = load_operators()
    table = read_table()
    taken = {(row["file"], row["old"]) for row in table}
    groups = [UNITS + ACL_UNITS, WRAPPER_UNITS, BUFFER_UNITS]
    pools = [[row for row in candidates(operators, units) if (row["file"], row["old"]) not in taken]
             for units in groups]
    print(f"draw: {sum(len(pool) for pool in pools)} candidate lines, "
          f"{len(table)} rows already in the table, drawing for {' '.join(wanted)}")

    # Shuffle each class of each group once for every draw
    queues = {}
    for kind in ("control", "datapath"):
        queues[kind] = []
        for pool in pools:
            queues[kind] += shuffle([row for row in pool if row["class"] == kind])
    next_id = len(table) + 1
    added = []

    def take(row, kind):
        nonlocal next_id
        queues[kind].remove(row)
        row["id"] = f"M{next_id:02d}"
        row["status"] = "active"
        next_id += 1
        added.append(row)
        print(f"draw: {row['id']} {kind:8} {row['operator']:16} {row['file']}:{row['line']}")

    # Fill each class of the route units
    for kind in ("control", "datapath") if set(UNITS) & set(wanted) else ():
        # Count the active rows of this class per unit
        active = [row for row in table
                  if row["class"] == kind and is_active(row) and unit_of(row["file"]) in UNITS]
        per_unit = {unit: 0 for unit in UNITS}
        for row in active:
            per_unit[unit_of(row["file"])] += 1

        # Take lines from the unit with the fewest rows, in shuffled order
        queue = [row for row in queues[kind] if row["unit"] in UNITS and row["unit"] in wanted]
        print(f"draw: {kind}, {len(queue)} route candidates, {len(active)} active route rows")
        units = list(dict.fromkeys(row["unit"] for row in queue))
        need = PER_CLASS - len(active)
        while need > 0 and units:
            unit = min(units, key=lambda name: (per_unit[name], units.index(name)))
            picks = [row for row in queues[kind] if row["unit"] == unit]
            if not picks:
                units.remove(unit)
                continue
            take(picks[0], kind)
            per_unit[unit] += 1
            need -= 1
        if need > 0:
            print(f"draw: only {PER_CLASS - need} {kind} route rows could be drawn")
            return 1

    # Give each ACL unit its share, taking the class with fewer active rows
    for unit in [unit for unit in ACL_UNITS if unit in wanted]:
        while True:
            rows = [row for row in table + added if is_active(row)]
            own = [row for row in rows if unit_of(row["file"]) == unit]
            if len(own) >= UNIT_SHARE:
                break
            control = sum(row["class"] == "control" for row in rows)
            order = ["control", "datapath"] if 2 * control <= len(rows) else ["datapath", "control"]
            picks = [(row, kind) for kind in order for row in queues[kind] if row["unit"] == unit]
            if not picks:
                print(f"draw: only {len(own)} rows could be drawn for {unit}")
                return 1
            take(*picks[0])

    # Give each wrapper and buffer unit its share, half of it control
    shares = [(unit, WRAPPER_SHARE) for unit in WRAPPER_UNITS]
    shares += [(unit, BUFFER_SHARE) for unit in BUFFER_UNITS]
    for unit, share in [(unit, share) for unit, share in shares if unit in wanted]:
        while True:
            own = [row for row in table + added if is_active(row) and unit_of(row["file"]) == unit]
            if len(own) >= share:
                break
            control = sum(row["class"] == "control" for row in own)
            order = ["control", "datapath"] if 2 * control <= len(own) else ["datapath", "control"]
            picks = [(row, kind) for kind in order for row in queues[kind] if row["unit"] == unit]
            if not picks:
                print(f"draw: only {len(own)} rows could be drawn for {unit}")
                return 1
            take(*picks[0])

    # Write the table, old rows first and unchanged
    with TABLE.open("w") as handle:
        handle.write(HEADER)
        handle.write("\t".join(COLUMNS) + "\n")
        for row in table + added:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
    print(f"draw: {len(added)} rows added, {len(table) + len(added)} rows in {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
