#!/usr/bin/env python3
import argparse
import collections
import os
import subprocess
import sys


def read_exclusions(path, root):
    # FILE | text of the first line | text of the last line | reason, or FILE | text | reason for
    # one line. The range is found by its text, so an edit that moves it is followed and an edit
    # that changes it leaves the exclusion stale.
    exclusions = []
    problems = []
    sources = {}
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = [field.strip() for field in line.split(" | ")]
            if len(fields) not in (3, 4) or not fields[-1]:
                problems.append("exclusion without file, anchor and reason: " + line)
                continue
            name, first_text, last_text = fields[0], fields[1], fields[-2]
            if name not in sources:
                try:
                    with open(os.path.join(root, name)) as source:
                        sources[name] = [text.strip() for text in source]
                except OSError:
                    problems.append("exclusion names a missing file: " + line)
                    continue
            text = sources[name]
            starts = [number for number, value in enumerate(text, 1) if value == first_text]
            if len(starts) != 1:
                problems.append(
                    "stale exclusion, %d lines of %s read '%s'" % (len(starts), name, first_text)
                )
                continue
            ends = [n for n in range(starts[0], len(text) + 1) if text[n - 1] == last_text]
            if not ends:
                problems.append("stale exclusion, no line '%s' after '%s'" % (last_text, first_text))
                continue
            exclusions.append((name, starts[0], ends[0]))
    return exclusions, problems


def matching_exclusion(exclusions, name, line):
    for exclusion in exclusions:
        file, first, last = exclusion
        if name == file and first <= line <= last:
            return exclusion
    return None


def expected_data(results_path, data_dir, simulator):
    # every run of the simulator writes its data under the run's name, with
    # slashes turned into underscores
    problems = []
    data = []
    with open(results_path) as handle:
        for line in handle:
            status, _, name = line.strip().partition(" ")
            if status == "fail":
                problems.append("test failed: " + name)
            if simulator not in name.split("/"):
                continue
            path = os.path.join(data_dir, name.replace("/", "_") + ".dat")
            if os.path.exists(path) and os.path.getsize(path) > 0:
                data.append(path)
            elif status != "fail":
                problems.append("no coverage data from " + name)
    if not data:
        problems.append("no coverage data in " + data_dir)
    return data, problems


def read_cover_points(path, cover_file):
    # records of a coverage data file are C '<key 0x01 value 0x02 ...>' count
    points = {}
    with open(path, errors="replace") as handle:
        for record in handle:
            if not record.startswith("C '"):
                continue
            body, _, count = record.rstrip().rpartition("' ")
            fields = dict(
                item.split("\x02", 1) for item in body[3:].split("\x01") if "\x02" in item
            )
            if fields.get("t") not in ("covergroup", "user"):
                continue
            if not fields.get("f", "").endswith(cover_file):
                continue
            name = fields.get("h", "")
            if fields["t"] == "user":
                name = "property " + name.rpartition(".")[2]
            points[name] = points.get(name, 0) + int(count)
    return points


def report_cover_points(data, cover_file):
    # every bin of every cover point must be hit in each build
    by_build = collections.defaultdict(dict)
    for path in data:
        build = "large" if "_large_" in os.path.basename(path) else "small"
        for name, count in read_cover_points(path, cover_file).items():
            by_build[build][name] = by_build[build].get(name, 0) + count
    missed = 0
    for build in ("large", "small"):
        points = by_build.get(build)
        if not points:
            print("no cover points from the %s build" % build)
            missed += 1
            continue
        groups = collections.defaultdict(list)
        for name, count in points.items():
            groups[name.rsplit(".", 1)[0]].append((name, count))
        for group in sorted(groups):
            bins = groups[group]
            hit = sum(1 for _, count in bins if count)
            print("cover %-6s %-44s %4d of %4d" % (build, group, hit, len(bins)))
            for name, count in sorted(bins):
                if not count:
                    print("  not hit: %s" % name)
                    missed += 1
    print("cover points %s" % ("all hit" if not missed else "missed: %d" % missed))
    return missed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--results", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--simulator", default="verilator")
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--source", default="rtl/")
    parser.add_argument("--cover-file", default="dv/tb/tb_cover.svh")
    args = parser.parse_args()

    if not os.path.exists(args.results):
        print("no test results in %s, run make test first" % args.results)
        return 1
    data, problems = expected_data(args.results, args.data, args.simulator)
    for problem in problems:
        print(problem)
    if not data:
        return 1

    os.makedirs(args.out, exist_ok=True)
    info = os.path.join(args.out, "coverage.info")
    subprocess.run(["verilator_coverage", "--write-info", info] + data, check=True)

    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    exclusions, stale = read_exclusions(args.exclusions, ".")
    for problem in stale:
        print(problem)
    problems += stale
    used = set()
    name = None
    with open(info) as handle:
        for record in handle:
            record = record.strip()
            if record.startswith("SF:"):
                name = os.path.relpath(record[3:])
                continue
            if name is None or not name.startswith(args.source):
                continue
            if not record.startswith(("DA:", "BRDA:")):
                continue
            kind, _, fields = record.partition(":")
            fields = fields.split(",")
            line = int(fields[0])
            exclusion = matching_exclusion(exclusions, name, line)
            if exclusion:
                used.add(exclusion)
                continue
            if kind == "DA":
                lines[name][line] = lines[name].get(line, 0) + int(fields[1])
            else:
                key = (line, fields[1], fields[2])
                taken = 0 if fields[3] == "-" else int(fields[3])
                branches[name][key] = branches[name].get(key, 0) + taken

    # an exclusion that covers nothing has lost its line
    for exclusion in exclusions:
        if exclusion not in used:
            problems.append("exclusion matches no coverage point: %s:%d-%d" % exclusion)
            print(problems[-1])

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print("%-44s %14s %14s" % ("file", "lines", "branches"))
    totals = [0, 0, 0, 0]
    for file in sorted(set(lines) | set(branches)):
        line_hit = sum(1 for count in lines[file].values() if count)
        branch_hit = sum(1 for count in branches[file].values() if count)
        counts = [line_hit, len(lines[file]), branch_hit, len(branches[file])]
        totals = [total + count for total, count in zip(totals, counts)]
        print(
            "%-44s %6.1f%% %6d %6.1f%% %6d"
            % (file, percent(counts[0], counts[1]), counts[1], percent(counts[2], counts[3]), counts[3])
        )
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    print("%-44s %6.1f%% %6d %6.1f%% %6d" % ("total", line_percent, totals[1], branch_percent, totals[3]))

    # uncovered points, for the reader of the log
    with open(os.path.join(args.out, "uncovered.txt"), "w") as handle:
        for file in sorted(lines):
            for line in sorted(line for line, count in lines[file].items() if not count):
                handle.write("%s:%d line\n" % (file, line))
        for file in sorted(branches):
            for line, block, branch in sorted(key for key, count in branches[file].items() if not count):
                handle.write("%s:%d branch %s %s\n" % (file, line, block, branch))

    met = line_percent >= args.goal and branch_percent >= args.goal and totals[1] > 0
    print("coverage goal of %.0f percent %s" % (args.goal, "met" if met else "missed"))

    missed = report_cover_points(data, args.cover_file)
    return 0 if met and not problems and not missed else 1


if __name__ == "__main__":
    sys.exit(main())
