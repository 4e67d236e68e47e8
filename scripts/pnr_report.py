#!/usr/bin/env python3
"""Print the sign-off figures of finished layouts and fail on any miss."""

import argparse
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
CLOCK_SOURCES = ("func_clk", "bist_clk")
CLOCK_PAIRS = (("tck", "bist_clk"), ("pclk", "bist_clk"), ("func_clk", "bist_clk"),
               ("bist_clk", "tck"), ("bist_clk", "pclk"), ("bist_clk", "func_clk"))
# report key of each crossing and how it is named
CROSSINGS = tuple((f"crossing {launch} {capture}", f"from {launch} to {capture}")
                  for launch, capture in CLOCK_PAIRS) + tuple(
    (f"flush {launch}", f"from {launch} through the flush flag to bist_clk") for launch in ("tck", "pclk"))


def read_figures(path):
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        key = " ".join(words[:-1])
        try:
            figures[key] = float(words[-1])
        except ValueError:
            raise SystemExit(f"{path}:{number}: unparsed line: {line}")
    return figures


def check_layout(work):
    designs = sorted((work / "reports" / "asap7").glob("*/base"))
    if len(designs) != 1:
        raise SystemExit(f"{work}: expected the reports of one design, found {len(designs)}")
    reports = designs[0]
    build = reports.parent.name
    signoff = reports / "6_signoff.rpt"
    drc = reports / "5_route_drc.rpt"
    for path in (signoff, drc):
        if not path.is_file():
            raise SystemExit(f"{build}: missing report {path}")

    figures = read_figures(signoff)
    needed = ["cells", "area", "nets", "routed"]
    needed += [f"{kind}{scope} {corner}" for corner in CORNERS for kind in ("setup", "hold")
               for scope in ("", " all")]
    needed += [f"{figure} {source} {corner} {kind}" for figure in ("insertion", "budget")
               for source in CLOCK_SOURCES for corner in CORNERS for kind in ("min", "max")]
    needed += [f"{key} {corner} {figure}" for key, _ in CROSSINGS
               for corner in CORNERS for figure in ("delay", "limit", "slack")]
    missing = [key for key in needed if key not in figures]
    if missing:
        raise SystemExit(f"{build}: no {', '.join(missing)} in {signoff}")

    violations = len(re.findall(r"^\s*violation type", drc.read_text(), re.MULTILINE))

    print(f"{build}: {figures['cells']:.0f} cells, area {figures['area']:.1f} um2, "
          f"{figures['routed']:.0f} of {figures['nets']:.0f} nets routed, "
          f"{violations} DRC violations")
    failures = []
    for corner in CORNERS:
        setup = figures[f"setup {corner}"]
        hold = figures[f"hold {corner}"]
        setup_all = figures[f"setup all {corner}"]
        hold_all = figures[f"hold all {corner}"]
        print(f"{build}: {corner} worst setup slack {setup:.2f} ps, worst hold slack {hold:.2f} ps "
              f"(every timed path {setup_all:.2f} and {hold_all:.2f} ps)")
        if min(setup, hold, setup_all, hold_all) < 0:
            failures.append(f"negative slack at {corner}")
        for source in CLOCK_SOURCES:
            low, high = (figures[f"insertion {source} {corner} {kind}"] for kind in ("min", "max"))
            low_budget, high_budget = (figures[f"budget {source} {corner} {kind}"] for kind in ("min", "max"))
            print(f"{build}: {corner} dom_clk insertion delay from {source} {low:.2f} to {high:.2f} ps, "
                  f"budget {low_budget:.2f} to {high_budget:.2f} ps")
            if low < low_budget or high > high_budget:
                failures.append(f"dom_clk insertion delay from {source} outside its budget at {corner}")
        crossings = []
        for key, name in CROSSINGS:
            delay, limit, slack = (figures[f"{key} {corner} {figure}"]
                                   for figure in ("delay", "limit", "slack"))
            crossings.append((slack, delay, limit, name))
            if slack < 0 or delay > limit:
                failures.append(f"crossing {name} over its bound at {corner}")
        slack, delay, limit, name = min(crossings)
        print(f"{build}: {corner} worst crossing {name}, delay {delay:.2f} ps "
              f"against {limit:.2f} ps, slack {slack:.2f} ps")
        for slack, delay, limit, name in crossings:
            print(f"{build}: {corner}   crossing {name}, delay {delay:.2f} ps "
                  f"against {limit:.2f} ps, slack {slack:.2f} ps")
    if figures["routed"] != figures["nets"]:
        failures.append("unrouted nets")
    if violations:
        failures.append("DRC violations")
    for failure in failures:
        print(f"{build}: FAIL {failure}")
    return not failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", nargs="+", type=pathlib.Path,
                        help="work folder of one build's layout")
    args = parser.parse_args()
    results = [check_layout(work) for work in args.work]
    sys.exit(0 if all(results) else 1)


if __name__ == "__main__":
    main()
