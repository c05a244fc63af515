#!/usr/bin/env python3
"""Table of the make pnr runs under a flow work folder, one row per run."""

import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "ihp-sg13g2"
CORNERS = ("slow", "fast")
CHECKS = ("setup", "hold", "recovery", "removal")
SLACK_LINE = re.compile(r"^(\w+) (setup|hold|recovery|removal) (-?\d+(?:\.\d+)?|unconstrained)$")
GLUE_SCRIPT = Path(__file__).with_name("glue.tcl")


class Run:
    def __init__(self, work, nickname):
        self.name = nickname
        self.logs = work / "logs" / PLATFORM / nickname / "base"
        self.reports = work / "reports" / PLATFORM / nickname / "base"
        self.problems = []
        self.metric_files = {}

    def metric(self, file_name, key):
        path = self.logs / file_name
        if path not in self.metric_files:
            self.metric_files[path] = None
            if not path.is_file():
                self.problems.append(f"missing {path}")
            else:
                try:
                    self.metric_files[path] = json.loads(path.read_text())
                except json.JSONDecodeError as error:
                    self.problems.append(f"unparsed {path}: {error}")
        metrics = self.metric_files[path]
        if metrics is None:
            return None
        if key not in metrics:
            self.problems.append(f"no {key} in {path}")
            return None
        return metrics[key]

    def slacks(self):
        path = self.reports / "6_corner_slack.rpt"
        found = {}
        if not path.is_file():
            self.problems.append(f"missing {path}")
            return found
        for number, line in enumerate(path.read_text().splitlines(), 1):
            slack = SLACK_LINE.match(line.strip())
            if slack:
                corner, check, value = slack.groups()
                found[corner, check] = value
            else:
                self.problems.append(f"unparsed line {number} of {path}: {line!r}")
        for corner in CORNERS:
            for check in CHECKS:
                if (corner, check) not in found:
                    self.problems.append(f"no {corner} {check} slack in {path}")
                elif check in ("recovery", "removal") and found[corner, check] == "unconstrained":
                    self.problems.append(f"{corner} {check} is unconstrained in {path}")
        return found


def holds(unit):
    """What a run lays out: a unit with every module below it, or the glue."""
    if unit != "wv_top_glue":
        return unit
    kept = re.search(r"^set kept_units \{([^}]*)\}", GLUE_SCRIPT.read_text(), re.MULTILINE)
    return "wv_top's own logic" + "".join(f", {name}" for name in kept.group(1).split())


def number(value, digits):
    return "missing" if value is None else f"{float(value):.{digits}f}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", nargs="?", default="build/pnr", help="flow work folder")
    args = parser.parse_args()

    work = Path(args.work)
    run_root = work / "logs" / PLATFORM
    # A run that stopped after synthesis (make synth) is not a layout run
    started = sorted(run_root.glob("*/base/2_1_floorplan.log")) if run_root.is_dir() else []
    nicknames = [path.parent.parent.name for path in started]
    if not nicknames:
        print(f"no make pnr run under {run_root}", file=sys.stderr)
        return 1

    header = ["run", "holds", "routed", "DRC violations"]
    header += [f"{check} {corner} (ns)" for corner in CORNERS for check in CHECKS]
    header += ["cells", "area (um2)"]
    print("| " + " | ".join(header) + " |")
    print("|" + "---|" * len(header))

    failed = False
    for nickname in nicknames:
        run = Run(work, nickname)
        drc = run.metric("5_2_route.json", "detailedroute__route__drc_errors")
        cells = run.metric("6_report.json", "finish__design__instance__count__stdcell")
        area = run.metric("6_report.json", "finish__design__instance__area__stdcell")
        slack = run.slacks()
        routed = "yes" if drc is not None and cells is not None else "no"
        unit = nickname.removeprefix("wehrlite_vr_") if nickname != "wehrlite_vr" else "wv_top"
        row = [unit, holds(unit), routed, number(drc, 0)]
        row += [slack.get((corner, check), "missing") for corner in CORNERS for check in CHECKS]
        row += [number(cells, 0), number(area, 0)]
        print("| " + " | ".join(row) + " |")
        for problem in run.problems:
            print(f"{nickname}: {problem}", file=sys.stderr)
        failed = failed or bool(run.problems)

    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
