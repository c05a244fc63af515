#!/usr/bin/env python3
import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "test", "old", "new"]

UNITS = ["regs", "reset_ctrl", "timebase", "sense", "ref", "comp", "comb", "dist", "dpwm"]
SEED = "wehrlite-mutants-1"

# LINE SELECTION

SKIP_START = re.compile(
    r"^\s*(//|/\*|\*|`|module\b|endmodule\b|package\b|endpackage\b|import\b|input\b|"
    r"output\b|inout\b|logic\b|wire\b|reg\b|bit\b|int\b|integer\b|longint\b|localparam\b|"
    r"parameter\b|typedef\b|enum\b|struct\b|union\b|function\b|endfunction\b|task\b|"
    r"endtask\b|genvar\b|generate\b|endgenerate\b|begin\b|end\b|endcase\b|else\b\s*(begin)?\s*$|"
    r"always_ff\b|always_comb\b|always_latch\b|always\b|initial\b|final\b|assert\b|assume\b|"
    r"cover\b|property\b|for\s*\(\s*genvar|\.|\)|\}|\$)"
)
DECLARATION = re.compile(r"^\s*(?!assign\b|return\b)[A-Za-z_]\w*(::\w+)?(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*(\s*\[[^\]]*\])*\s*[;,=]")
INSTANCE = re.compile(r"^\s*[A-Za-z_]\w*\s+(#\s*\(|[A-Za-z_]\w*\s*\()")
CONTROL = re.compile(r"\bif\s*\(|\bcase\s*\(|==|!=|&&|\|\||\?|[^<>=!]>=|\bstate\w*\s*<?=")


def code_and_comment(line):
    index = line.find("//")
    if index < 0:
        return line, ""
    return line[:index], line[index:]


def is_candidate(line):
    code, _ = code_and_comment(line)
    code = re.sub(r"^(\s*)(end\s+)?else\s+(?=\S)(?!begin\b)", r"\1", code)
    if not code.strip() or "\t" in line:
        return False
    if SKIP_START.match(code) or DECLARATION.match(code) or INSTANCE.match(code):
        return False
    if "$" in code or "lint_" in line:
        return False
    if re.match(r"^\s*for\s*\(", code):
        return False
    return "=" in code or re.search(r"\bif\s*\(|\bcase\s*\(", code) is not None


def classify(line):
    code, _ = code_and_comment(line)
    return "control" if CONTROL.search(code) or relational_spans(code) else "datapath"


# OPERATORS
# Each takes the code part of a line and a choice bit, and returns the
# mutated code or None when it does not apply.


def depth_map(code):
    depth = []
    level = 0
    for char in code:
        if char in "([{":
            level += 1
        depth.append(level)
        if char in ")]}":
            level -= 1
    return depth


def bracket_depth(code):
    """Depth inside square brackets only, where a change would alter a width."""
    return depth_map(re.sub(r"[(){}]", " ", code))


def in_cast_width(code, position):
    """True inside a parenthesized width such as (TickW + 1)'(x)."""
    level = 0
    for index in range(position, -1, -1):
        if code[index] == ")":
            level += 1
        elif code[index] == "(":
            if level == 0:
                break
            level -= 1
    else:
        return False
    level = 0
    for close in range(position, len(code)):
        if code[close] == "(":
            level += 1
        elif code[close] == ")":
            if level == 0:
                return code[close + 1: close + 2] == "'"
            level -= 1
    return False


def relational_spans(code):
    """Comparison operators, leaving out shifts, arrows and the <= of an assignment."""
    spans = []
    depth = depth_map(code)
    for match in re.finditer(r"(?<![<>=!-])(<=|>=|<|>)(?![<>=])", code):
        start, end = match.span()
        text = match.group(1)
        if text == "<=" and depth[start] == 0:
            continue
        spans.append((start, end, text))
    return spans


def op_swap_add_sub(code, choice):
    pattern = re.compile(r"(?<=[\w\)\]}])(\s*)([+-])(?![+\-:=])(\s*)(?=[\w\(\{'~!])")
    depth = bracket_depth(code)
    for match in pattern.finditer(code):
        if depth[match.start(2)] > 0 or in_cast_width(code, match.start(2)):
            continue
        if re.search(r"\d'[sS]?[dDhHbB]?[0-9a-fA-F_]*$", code[: match.start()]) and match.group(2) == "-":
            continue
        swapped = "-" if match.group(2) == "+" else "+"
        return code[: match.start(2)] + swapped + code[match.end(2):]
    return None


def op_invert_equality(code, choice):
    match = re.search(r"(?<![=!])(==|!=)(?!=)", code)
    if not match:
        return None
    swapped = "!=" if match.group(1) == "==" else "=="
    return code[: match.start()] + swapped + code[match.end():]


def op_invert_relation(code, choice):
    spans = relational_spans(code)
    if not spans:
        return None
    start, end, text = spans[0]
    swapped = {"<": ">=", ">=": "<", ">": "<=", "<=": ">"}[text]
    return code[:start] + swapped + code[end:]


def op_invert_if(code, choice):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    open_index = match.end() - 1
    level = 0
    for index in range(open_index, len(code)):
        if code[index] == "(":
            level += 1
        elif code[index] == ")":
            level -= 1
            if level == 0:
                condition = code[open_index + 1: index]
                return code[: open_index + 1] + "!(" + condition + ")" + code[index:]
    return None


def op_swap_and_or(code, choice):
    match = re.search(r"&&|\|\|", code)
    if match:
        swapped = "||" if match.group() == "&&" else "&&"
        return code[: match.start()] + swapped + code[match.end():]
    match = re.search(r"(?<![&|])([&|])(?![&|=\->])", code)
    if match:
        swapped = "|" if match.group(1) == "&" else "&"
        return code[: match.start()] + swapped + code[match.end():]
    return None


def op_drop_not(code, choice):
    match = re.search(r"!(?!=)|~(?![\^&|])", code)
    if not match:
        return None
    return code[: match.start()] + code[match.end():]


def op_swap_ternary(code, choice):
    question = code.find("?")
    if question < 0:
        return None
    depth = depth_map(code)
    level = depth[question]
    colon = None
    nested = 0
    for index in range(question + 1, len(code)):
        char = code[index]
        if depth[index] < level or (char in ";," and depth[index] == level):
            break
        if depth[index] != level:
            continue
        if char == "?":
            nested += 1
        elif char == ":" and code[index - 1] not in "+-" and code[index + 1: index + 2] != ":":
            if nested == 0:
                colon = index
                break
            nested -= 1
    if colon is None:
        return None
    end = colon + 1
    while end < len(code):
        if depth[end] < level or (code[end] in ";," and depth[end] == level):
            break
        if code[end] == ")" and depth[end] == level:
            break
        end += 1
    true_arm = code[question + 1: colon]
    false_arm = code[colon + 1: end]
    if not true_arm.strip() or not false_arm.strip() or true_arm.strip() == false_arm.strip():
        return None
    return (code[: question + 1] + " " + false_arm.strip() + " : " + true_arm.strip() +
            (" " if false_arm.endswith(" ") else "") + code[end:])


def op_constant(code, choice):
    match = re.search(r"(\d+)'([sS]?)([dDhHbB])([0-9a-fA-F_]+)", code)
    if match and bracket_depth(code)[match.start()] > 0:
        match = None
    if match:
        width = int(match.group(1))
        base = {"d": 10, "h": 16, "b": 2}[match.group(3).lower()]
        value = int(match.group(4).replace("_", ""), base)
        new_value = 0 if (value != 0 and choice) else value + 1
        if new_value >= (1 << width):
            new_value = 0
        digits = {10: str(new_value), 16: format(new_value, "x"), 2: format(new_value, "b")}[base]
        literal = f"{width}'{match.group(2)}{match.group(3)}{digits}"
        return code[: match.start()] + literal + code[match.end():]
    match = re.search(r"(?<![\w'])'([01])(?!\w)", code)
    if match:
        flipped = "1" if match.group(1) == "0" else "0"
        return code[: match.start()] + "'" + flipped + code[match.end():]
    depth = bracket_depth(code)
    for match in re.finditer(r"(?<![\w'.])(\d+)(?![\w'.])", code):
        if depth[match.start()] > 0:
            continue
        value = int(match.group(1))
        new_value = 0 if (value != 0 and choice) else value + 1
        return code[: match.start()] + str(new_value) + code[match.end():]
    return None


def op_shift_amount(code, choice):
    match = re.search(r"(<<<|>>>|<<|>>)(\s*)(\d+)\b", code)
    if match:
        return code[: match.start(3)] + str(int(match.group(3)) + 1) + code[match.end(3):]
    match = re.search(r"(<<<|>>>|<<|>>)(\s*)([A-Za-z_][\w.]*(\[[^\]]*\])*(\.\w+)*|\([^()]*\))", code)
    if match and not code[: match.start()].rstrip().endswith(("<", ">")):
        return code[: match.end(3)] + " + 1" + code[match.end(3):]
    return None


CONTROL_OPERATORS = [
    ("invert_equality", op_invert_equality),
    ("invert_relation", op_invert_relation),
    ("invert_if", op_invert_if),
    ("swap_and_or", op_swap_and_or),
    ("drop_not", op_drop_not),
    ("swap_ternary", op_swap_ternary),
    ("constant", op_constant),
]
DATAPATH_OPERATORS = [
    ("swap_add_sub", op_swap_add_sub),
    ("constant", op_constant),
    ("shift_amount", op_shift_amount),
    ("swap_and_or", op_swap_and_or),
    ("drop_not", op_drop_not),
    ("swap_ternary", op_swap_ternary),
]
OPERATORS = dict(CONTROL_OPERATORS + DATAPATH_OPERATORS)


def apply_operator(name, line, choice):
    code, comment = code_and_comment(line)
    mutated = OPERATORS[name](code, choice)
    if mutated is None or mutated == code:
        return None
    return mutated + comment


def applicable(line, klass, choice):
    operators = CONTROL_OPERATORS if klass == "control" else DATAPATH_OPERATORS
    return [(name, apply_operator(name, line, choice)) for name, _ in operators
            if apply_operator(name, line, choice) is not None]


# DETERMINISTIC CHOICES


def random_source(key, path):
    """Writes a byte stream derived from the seed and key, for shuf --random-source."""
    data = bytearray()
    counter = 0
    while len(data) < 65536:
        data += hashlib.sha256(f"{SEED}:{key}:{counter}".encode()).digest()
        counter += 1
    path.write_bytes(bytes(data))


def pick(key, count):
    digest = hashlib.sha256(f"{SEED}:{key}".encode()).digest()
    return int.from_bytes(digest[:8], "big") % count


def shuffle(items, key, scratch):
    source = scratch / f"random-{key}"
    random_source(key, source)
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return [item for item in result.stdout.splitlines() if item]


# UNITS, FILES AND TESTS


def unit_of(path):
    for unit in sorted(UNITS, key=len, reverse=True):
        if re.fullmatch(rf"wv_{unit}(_\w+)?\.sv", path.name):
            return unit
    return None


def unit_files():
    files = {}
    for path in sorted((ROOT / "rtl").glob("wv_*.sv")):
        unit = unit_of(path)
        if unit:
            files.setdefault(unit, []).append(path)
    return files


def first_test(makefile, preferred):
    """The first test of a test.mk whose name holds one of the preferred words, in
    their order, else its first test."""
    if not makefile.exists():
        return None
    tests = re.findall(r"\btest-[\w.-]+(?=:)", makefile.read_text())
    for word in preferred:
        chosen = [test for test in tests if word and word in test]
        if chosen:
            return chosen[0]
    return tests[0] if tests else None


def unit_test(unit, path):
    """A test named after the file's own part of the unit (wv_sense_slow.sv gives
    sense_slow), else the unit's random test, else a top-level test."""
    part = re.fullmatch(rf"wv_{unit}_(\w+)\.sv", Path(path).name)
    words = [f"{unit}_{part.group(1)}" if part else None, "random"]
    return (first_test(ROOT / "dv" / "unit" / unit / "test.mk", words) or
            first_test(ROOT / "dv" / "top" / "test.mk", ["top_"]) or "none")


# TABLE


def read_table():
    if not TABLE.exists():
        return []
    rows = []
    lines = TABLE.read_text().splitlines()
    for text in lines[1:]:
        fields = text.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"malformed row in {TABLE.name}: {text}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(rows):
    with TABLE.open("w") as out:
        out.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            out.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def shares(sizes, total):
    """Largest-remainder split of total over units, at least one row per unit."""
    units = [unit for unit in sizes if sizes[unit] > 0]
    if not units:
        return {}
    grand = sum(sizes[unit] for unit in units)
    quota = {unit: max(1.0, total * sizes[unit] / grand) for unit in units}
    result = {unit: int(quota[unit]) for unit in units}
    order = sorted(units, key=lambda unit: quota[unit] - result[unit], reverse=True)
    index = 0
    while sum(result.values()) < total:
        result[order[index % len(order)]] += 1
        index += 1
    while sum(result.values()) > total:
        largest = max(units, key=lambda unit: result[unit])
        result[largest] -= 1
    return result


RESET_IF = re.compile(r"^(\s*)if\s*\(\s*!\s*\w*rst\w*\s*\)\s*begin")


def candidates(files):
    """Candidate lines by class. Reset branches are left out, because a reset
    value behind a valid flag is an equivalent mutant on most lines."""
    found = {"control": [], "datapath": []}
    for path in files:
        reset_indent = None
        lines = path.read_text().splitlines()
        for number, line in enumerate(lines, start=1):
            if reset_indent is not None:
                if line.startswith(reset_indent + "end"):
                    reset_indent = None
                continue
            match = RESET_IF.match(line)
            if match:
                reset_indent = match.group(1)
                continue
            following = lines[number] if number < len(lines) else ""
            if is_candidate(line) and not re.search(r"\$(error|fatal)", following):
                klass = classify(line)
                if applicable(line, klass, 0):
                    found[klass].append((path, number, line))
    return found


def fill(total, scratch, dry_run):
    rows = read_table()
    if len(rows) >= total:
        print(f"{len(rows)} rows already, nothing drawn")
        return
    used = {(row["file"], row["line"]) for row in rows}
    files = unit_files()
    pools = {unit: candidates(paths) for unit, paths in files.items()}
    sizes = {unit: len(pools[unit]["control"]) + len(pools[unit]["datapath"]) for unit in pools}
    target = shares(sizes, total)
    have = {}
    for row in rows:
        have.setdefault(row["unit"], {"control": 0, "datapath": 0})[row["class"]] += 1
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])

    # Half control, half datapath, the odd row of a unit alternating between them
    odd_to_control = True
    for unit in UNITS:
        if unit not in target:
            continue
        want = target[unit]
        split = {"control": want // 2, "datapath": want // 2}
        if want % 2:
            split["control" if odd_to_control else "datapath"] += 1
            odd_to_control = not odd_to_control
        for klass, other in (("control", "datapath"), ("datapath", "control")):
            spare = split[klass] - len(pools[unit][klass])
            if spare > 0:
                split[klass] -= spare
                split[other] += spare
        done = have.get(unit, {"control": 0, "datapath": 0})
        for klass in ("control", "datapath"):
            missing = split[klass] - done[klass]
            if missing <= 0:
                continue
            keys = [f"{path.relative_to(ROOT)}:{number}" for path, number, _ in pools[unit][klass]
                    if (str(path.relative_to(ROOT)), str(number)) not in used]
            missing = min(missing, total - len(rows))
            for key in shuffle(keys, f"{unit}-{klass}-{next_id}", scratch)[:missing]:
                file_name, number = key.rsplit(":", 1)
                line = (ROOT / file_name).read_text().splitlines()[int(number) - 1]
                choices = applicable(line, klass, pick(f"{key}:bit", 2))
                name, new = choices[pick(key, len(choices))]
                rows.append({"id": f"m{next_id:02d}", "unit": unit, "file": file_name,
                             "line": number, "class": klass, "operator": name,
                             "test": unit_test(unit, file_name), "old": line, "new": new})
                used.add((file_name, number))
                next_id += 1
    if dry_run:
        for row in rows:
            print("\t".join(str(row[column]) for column in COLUMNS))
    else:
        write_table(rows)
    print(f"{len(rows)} rows in {TABLE.relative_to(ROOT)}")
    for unit in UNITS:
        count = sum(1 for row in rows if row["unit"] == unit)
        if count:
            print(f"  {unit:11s} {count}")
    for klass in ("control", "datapath"):
        print(f"  {klass:11s} {sum(1 for row in rows if row['class'] == klass)}")


def normalized(text):
    return re.sub(r"\s+", " ", text.strip())


def retarget(drop_gone):
    """Moves rows whose line moved. Several identical lines go to the one nearest
    the old number, and a line only reformatted gets its fault applied again."""
    rows = read_table()
    gone = []
    for row in rows:
        path = ROOT / row["file"]
        lines = path.read_text().splitlines() if path.exists() else []
        number = int(row["line"])
        if 0 < number <= len(lines) and lines[number - 1] == row["old"]:
            continue
        matches = [index + 1 for index, line in enumerate(lines) if line == row["old"]]
        if matches:
            found = min(matches, key=lambda match: abs(match - number))
            print(f"{row['id']}: line {number} moved to {found}")
            row["line"] = str(found)
            continue
        reformatted = []
        for index, line in enumerate(lines):
            if normalized(line) != normalized(row["old"]):
                continue
            for choice in (0, 1):
                new = apply_operator(row["operator"], line, choice)
                if new is not None and normalized(new) == normalized(row["new"]):
                    reformatted.append((index + 1, line, new))
                    break
        if reformatted:
            found, old, new = min(reformatted, key=lambda item: abs(item[0] - number))
            print(f"{row['id']}: line {number} reformatted at {found}")
            row.update({"line": str(found), "old": old, "new": new})
        else:
            gone.append(row["id"])
            print(f"{row['id']}: line gone" + (", row removed" if drop_gone else ""))
    if drop_gone:
        rows = [row for row in rows if row["id"] not in gone]
    write_table(rows)
    return 1 if gone and not drop_gone else 0


def main():
    parser = argparse.ArgumentParser(description="Draw mutant rows, or move rows whose line moved.")
    parser.add_argument("--total", type=int, default=30)
    parser.add_argument("--retarget", action="store_true")
    parser.add_argument("--drop-gone", action="store_true", help="with --retarget, remove rows whose line is gone")
    parser.add_argument("--dry-run", action="store_true")
    args = parser.parse_args()
    if args.retarget:
        sys.exit(retarget(args.drop_gone))
    with tempfile.TemporaryDirectory() as scratch:
        fill(args.total, Path(scratch), args.dry_run)


if __name__ == "__main__":
    main()
