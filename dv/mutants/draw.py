#!/usr/bin/env python3
"""Draws new mutant rows for one unit and appends them to mutants.tsv."""
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
SEED = "wehrlite-mutants-2"
TEST = {"reset_ctrl": "test-regs_directed"}  # units without a testbench of their own

SKIP = re.compile(r"^\s*(//|`|(input|output|logic|localparam|parameter|typedef|function|"
                  r"for|assert|cover|always\w*|module|import)\b)")
CONTROL = re.compile(r"\bif\s*\(|==|!=|&&|\|\||\?|[^<]<[^<=]|[^>]>[^>]|>=")
LITERAL = re.compile(r"(?<![\w'])(\d+'[bdh][0-9a-fA-F_]+|'[01]|\d+)(?![\w'(])")


def outside(code, start):
    """True outside part selects and cast widths, where a change would alter a width."""
    if code[:start].count("[") != code[:start].count("]"):
        return False
    return not any(cast.start() < start < cast.end() for cast in re.finditer(r"\([^()]*\)'", code))


def first(code, pattern, start=0):
    for match in re.finditer(pattern, code[start:]):
        if outside(code, start + match.start()):
            return start + match.start(), start + match.end(), match
    return None


def rhs_start(code):
    match = re.match(r"\s*(assign\s+)?[\w.\[\]:+ ]+?\s*<?=(?!=)\s*", code)
    return match.end() if match and not re.match(r"\s*(end\s+)?(else\s+)?if\b", code) else 0


def swap(code, pattern, table, start=0):
    hit = first(code, pattern, start)
    if not hit:
        return None
    text = hit[2].group(0)
    return code[:hit[0]] + text.replace(text.strip(), table[text.strip()]) + code[hit[1]:]


def invert_if(code):
    hit = first(code, r"\bif\s*\(")
    if not hit:
        return None
    depth, end = 1, hit[1]
    while depth:
        depth += {"(": 1, ")": -1}.get(code[end], 0)
        end += 1
    return code[:hit[1]] + "!(" + code[hit[1]:end - 1] + "))" + code[end:]


def swap_ternary(code):
    start = rhs_start(code)
    hit = first(code, r"\?", start)
    if not hit:
        return None
    depth, colon, end = 0, None, hit[1]
    while end < len(code) and depth >= 0 and not (depth == 0 and code[end] == ";"):
        depth += {"(": 1, "[": 1, ")": -1, "]": -1}.get(code[end], 0)
        colon = end if colon is None and depth == 0 and code[end] == ":" else colon
        end += 1
    if colon is None:
        return None
    return code[:hit[1]] + " " + code[colon + 1:end].strip() + " : " + \
        code[hit[1]:colon].strip() + code[end:]


def constant(code):
    hit = first(code, LITERAL, rhs_start(code))
    if not hit:
        return None
    text = hit[2].group(0)
    if text in ("'0", "'1"):
        new = "'1" if text == "'0" else "'0"
    elif "'" in text:
        width, value = text.split("'")
        number = int(value[1:].replace("_", ""), {"b": 2, "d": 10, "h": 16}[value[0]]) + 1
        new = f"{width}'d{number % (1 << int(width))}"
    else:
        new = str(int(text) + 1)
    return code[:hit[0]] + new + code[hit[1]:]


OPERATORS = {
    "swap_add_sub": lambda c: swap(c, r"(?<=[\w)\]]) ?[+-] ?(?=[\w(])", {"+": "-", "-": "+"},
                                   rhs_start(c)),
    "invert_equality": lambda c: swap(c, r"(?<![=!])[=!]=(?!=)", {"==": "!=", "!=": "=="},
                                      rhs_start(c)),
    "invert_relation": lambda c: swap(c, r"(?<=\w|\)) (<=|>=|<|>) ",
                                      {"<": ">=", ">": "<=", "<=": ">", ">=": "<"},
                                      rhs_start(c)),
    "invert_if": invert_if,
    "swap_and_or": lambda c: swap(c, r"&&|\|\||(?<= )[&|](?= )",
                                  {"&&": "||", "||": "&&", "&": "|", "|": "&"}, rhs_start(c)),
    "drop_not": lambda c: swap(c, r"!(?!=)|~", {"!": "", "~": ""}, rhs_start(c)),
    "swap_ternary": swap_ternary,
    "constant": constant,
    "shift_amount": lambda c: re.sub(r"(<<|>>>?) (\d+)", lambda m: f"{m[1]} {int(m[2]) + 1}",
                                     c, count=1) if re.search(r"(<<|>>>?) \d+", c) else None,
}


def shuffled(items, seed):
    """shuf on a random source made from the seed, so a draw repeats exactly."""
    with tempfile.NamedTemporaryFile() as source:
        for block in range(4096):
            source.write(hashlib.sha256(f"{seed}/{block}".encode()).digest())
        source.flush()
        result = subprocess.run(["shuf", f"--random-source={source.name}"], input="\n".join(items),
                                capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: draw.py UNIT COUNT")
    unit, count = sys.argv[1], int(sys.argv[2])
    rows = [line.split("\t") for line in TABLE.read_text().splitlines()[1:] if line.strip()]
    taken = {(row[2], row[7]) for row in rows}
    test = TEST.get(unit) or re.search(r"^TESTS \+= (\S+)", (ROOT / "dv" / "unit" / unit / "test.mk").read_text(),
                                       re.MULTILINE).group(1)

    # Candidates: assignments and conditions whose text is unique in the file,
    # without constant assignments (reset values mostly)
    candidates = []
    for path in sorted((ROOT / "rtl").glob(f"wv_{unit}.sv")) + sorted((ROOT / "rtl").glob(f"wv_{unit}_*.sv")):
        lines = path.read_text().splitlines()
        for number, line in enumerate(lines, 1):
            code = line.split("//")[0].rstrip()
            if SKIP.match(code) or lines.count(line) > 1 or (str(path.relative_to(ROOT)), line) in taken:
                continue
            if not re.search(r"<=|\bassign\b|\bif\s*\(", code) or re.search(r"<?=\s*[\w']*'[01bdh]?\w*;$", code):
                continue
            candidates.append(f"{path.relative_to(ROOT)}:{number}")

    seed = f"{SEED}/{unit}/{len(rows)}"
    wanted = {"control": (count + 1) // 2, "datapath": count // 2}
    next_id = 1 + max(int(row[0][1:]) for row in rows)
    for place in shuffled(candidates, seed):
        file, number = place.rsplit(":", 1)
        old = (ROOT / file).read_text().splitlines()[int(number) - 1]
        kind = "control" if CONTROL.search(old.split("//")[0]) else "datapath"
        if wanted[kind] == 0:
            continue
        for operator in shuffled(list(OPERATORS), f"{seed}/{place}"):
            code, comment = (old.split("//", 1) + [None])[:2]
            new = OPERATORS[operator](code)
            if new and new != code:
                new = new if comment is None else new + "//" + comment
                rows.append([f"m{next_id:02d}", unit, file, number, kind, operator, test, old, new])
                print("\t".join(rows[-1]))
                with TABLE.open("a") as table:
                    table.write("\t".join(rows[-1]) + "\n")
                next_id += 1
                wanted[kind] -= 1
                break
    if any(wanted.values()):
        sys.exit(f"too few candidate lines in {unit}: {wanted} not drawn")


if __name__ == "__main__":
    main()
