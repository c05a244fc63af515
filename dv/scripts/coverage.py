#!/usr/bin/env python3

import argparse
import re
import subprocess
import sys
from pathlib import Path

TARGET_PERCENT = 90.0
COVER_FILE = "dv/checkers/wv_cover_chk.sv"
RECORD = re.compile(r"^C '(.*)' (\d+)$")
SUMMARY = re.compile(r"^\s*(line|branch)\s*:\s*([\d.]+)% \(\s*(\d+)/\s*(\d+)\)$")
EXCLUSION = re.compile(r'^(\S+)\s+"([^"]+)"(?:\s+to\s+"([^"]+)")?\s+(\S.*)$')
COVER_LABEL = re.compile(r"(\w+)\s*:\s*cover\s+property\b")


class CoverageError(Exception):
    pass


def read_records(path):
    """Returns the (fields, count) pairs of one coverage file."""
    try:
        lines = path.read_text(errors="strict").splitlines()
    except (OSError, UnicodeDecodeError) as error:
        raise CoverageError(f"cannot read {path}: {error}")
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise CoverageError(f"{path} has no coverage header")
    records = []
    for number, text in enumerate(lines[1:], start=2):
        match = RECORD.match(text)
        if not match:
            raise CoverageError(f"{path}:{number} unparsed line")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, separator, value = item.partition("\x02")
            if not separator:
                raise CoverageError(f"{path}:{number} unparsed field")
            fields[key] = value
        for key in ("f", "l", "t"):
            if key not in fields:
                raise CoverageError(f"{path}:{number} has no field {key}")
        records.append((fields, int(match.group(2))))
    return records


def write_records(path, records):
    with path.open("w") as out:
        out.write("# SystemC::Coverage-3\n")
        for fields, count in records:
            key = "".join(f"\x01{name}\x02{value}" for name, value in fields.items())
            out.write(f"C '{key}' {count}\n")


def read_exclusions(path):
    """Returns {(file, line): (entry, reason)} for every line of each excluded range."""
    excluded = {}
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        match = EXCLUSION.match(text)
        if not match:
            raise CoverageError(f'{path}:{number} is not: file "text" [to "text"] reason')
        source, first, last, reason = match.groups()
        try:
            source_lines = Path(source).read_text().splitlines()
        except OSError:
            raise CoverageError(f"{path}:{number} names a missing file {source}")
        hits = [index for index, line in enumerate(source_lines) if first in line]
        if len(hits) != 1:
            raise CoverageError(f"{path}:{number} text matches {len(hits)} lines of {source}")
        end = hits[0]
        if last is not None:
            ends = [index for index in range(hits[0], len(source_lines))
                    if last in source_lines[index]]
            if not ends:
                raise CoverageError(f"{path}:{number} end text not found in {source}")
            end = ends[0]
        for index in range(hits[0], end + 1):
            excluded[(source, index + 1)] = (number, reason)
    return excluded


def cover_labels():
    labels = COVER_LABEL.findall(Path(COVER_FILE).read_text())
    if not labels:
        raise CoverageError(f"no cover property found in {COVER_FILE}")
    return labels


def known_issues(path):
    known = {}
    for line in path.read_text().splitlines():
        name, _, reason = line.partition(" ")
        if name.startswith("coverage_"):
            known[name] = reason
    return known


def merge(out, tests):
    files = []
    for test in tests:
        path = out / f"{test}.dat"
        if not path.is_file():
            raise CoverageError(f"no coverage file for {test} ({path}); its binary was built "
                                "without COVERAGE=1, or the test did not finish")
        read_records(path)
        files.append(str(path))
    merged = out / "merged.dat"
    result = subprocess.run(["verilator_coverage", "--write", str(merged)] + files,
                            capture_output=True, text=True)
    if result.returncode != 0 or not merged.is_file():
        raise CoverageError(f"verilator_coverage --write failed (exit {result.returncode}): "
                            f"{result.stderr.strip()}")
    return read_records(merged)


def rtl_points(records, excluded):
    """Sums each RTL line and branch point over the testbenches that instantiate it."""
    points = {}
    used = set()
    hit = set()
    for fields, count in records:
        if fields["t"] not in ("line", "branch") or not fields["f"].startswith("rtl/"):
            continue
        place = (fields["f"], int(fields["l"]))
        if place in excluded:
            used.add(place)
            if count > 0:
                hit.add(f"{place[0]}:{place[1]}")
            continue
        module = fields.get("page", "").partition("/")[2]
        fields = dict(fields, h=module)
        key = tuple(sorted(fields.items()))
        points[key] = points.get(key, 0) + count
    if hit:
        raise CoverageError("excluded lines that the tests reached: " + ", ".join(sorted(hit)))
    entries = {entry for entry, _ in excluded.values()}
    unused = sorted(entries - {excluded[place][0] for place in used})
    if unused:
        raise CoverageError("exclusions that remove no coverage point, lines "
                            + ", ".join(str(entry) for entry in unused))
    return [(dict(key), count) for key, count in points.items()]


def summarize(path):
    result = subprocess.run(["verilator_coverage", "--report", "summary", str(path)],
                            capture_output=True, text=True)
    if result.returncode != 0:
        raise CoverageError(f"verilator_coverage --report failed (exit {result.returncode})")
    figures = {}
    for line in result.stdout.splitlines():
        match = SUMMARY.match(line)
        if match:
            figures[match.group(1)] = (float(match.group(2)), int(match.group(3)),
                                       int(match.group(4)))
    for kind in ("line", "branch"):
        if kind not in figures or figures[kind][2] == 0:
            raise CoverageError(f"verilator_coverage reported no {kind} figure")
    return figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    try:
        excluded = read_exclusions(Path(args.exclusions))
        labels = cover_labels()
        records = merge(out, args.tests)
        rtl = rtl_points(records, excluded)
        write_records(out / "rtl.dat", rtl)
        figures = summarize(out / "rtl.dat")
        subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"),
                        "--annotate-points", str(out / "rtl.dat")],
                       capture_output=True, check=True)
    except (CoverageError, subprocess.CalledProcessError) as error:
        print(f"FAILED coverage: {error}")
        return 1

    counts = {label: None for label in labels}
    for fields, count in records:
        if fields["t"] == "user" and fields["f"] == COVER_FILE and fields.get("o") in counts:
            counts[fields["o"]] = (counts[fields["o"]] or 0) + count
    absent = [label for label, count in counts.items() if count is None]

    rows = [("lines", f"{figures['line'][0]:.1f}%", f"{figures['line'][1]}/{figures['line'][2]}",
             figures["line"][0] >= TARGET_PERCENT, "coverage_lines"),
            ("branches", f"{figures['branch'][0]:.1f}%",
             f"{figures['branch'][1]}/{figures['branch'][2]}",
             figures["branch"][0] >= TARGET_PERCENT, "coverage_branches")]
    for label, count in counts.items():
        if count is not None:
            rows.append((label, str(count), "hits", count > 0, f"coverage_{label}"))
        else:
            rows.append((label, "absent", "", False, None))

    report = [f"{'point':32} {'figure':>10} {'of':>12}  target",
              f"{'-' * 32} {'-' * 10} {'-' * 12}  ------"]
    for name, figure, detail, met, _ in rows:
        report.append(f"{name:32} {figure:>10} {detail:>12}  {'met' if met else 'missed'}")
    exclusion_count = len({entry for entry, _ in excluded.values()})
    report.append(f"tests merged: {len(args.tests)}, exclusions: {exclusion_count}")
    (out / "report.txt").write_text("\n".join(report) + "\n")

    misses = [point for point in rtl if point[1] == 0]
    with (out / "missed.txt").open("w") as missed:
        for fields, _ in sorted(misses, key=lambda item: (item[0]["f"], int(item[0]["l"]))):
            missed.write(f"{fields['f']}:{fields['l']} {fields['t']} {fields.get('o', '')}\n")

    covered_files = {fields["f"] for fields, _ in rtl}
    silent = [name for name in Path("rtl/wv_top.f").read_text().split()
              if name not in covered_files and name not in {f for f, _ in excluded}]
    if silent:
        print(f"NOTE {len(silent)} RTL files have no line or branch point: {' '.join(silent)}")

    known = known_issues(Path(args.known))
    failed = 0
    if absent:
        print(f"FAILED coverage: {len(absent)} cover points are in no coverage file, "
              f"first {absent[0]}")
        failed += 1
    for name, figure, detail, met, issue in rows:
        if issue is None:
            continue
        if met:
            if issue in known:
                print(f"NOTE {issue} is met but listed as a known issue")
        elif issue in known:
            print(f"KNOWN {issue}: {figure} ({known[issue]})")
        else:
            print(f"FAILED {issue}: {figure}")
            failed += 1
    print(f"coverage: lines {rows[0][1]} ({rows[0][2]}), branches {rows[1][1]} ({rows[1][2]}), "
          f"{sum(1 for row in rows[2:] if row[3])} of {len(rows) - 2} cover points hit, "
          f"report {out / 'report.txt'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
