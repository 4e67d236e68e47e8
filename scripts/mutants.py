#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

TABLE = "dv/mutants.tsv"
HAND_TABLE = "dv/mutants_hand.tsv"
TABLE_NOTE = (
    "# Deliberate test bugs: each row is a one-line fault that is applied only to a copy of"
    " rtl/ for mutation testing, never to the design itself."
)
HAND_NOTE = (
    "# Deliberate test bugs chosen by hand: each row is a one-line fault that is applied only to"
    " a copy of rtl/ to show that the tests catch it, never to the design itself."
)
NOTES = {TABLE: TABLE_NOTE, HAND_TABLE: HAND_NOTE}
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "state"]
UNFINISHED = ("compile timeout", "compile aborted")

# wrappers, packages and build tops hold no unit logic
SKIPPED_FILES = {
    "clb_pkg.sv",
    "clb_phase_shifter_table_pkg.sv",
    "clb_ring_table_pkg.sv",
    "clb_sync.sv",
    "clb_reset_sync.sv",
    "clb_clock_gate.sv",
    "clb_clock_or.sv",
    "clb_top.sv",
    "clb_large.sv",
    "clb_small.sv",
}

UNIT_TESTS = {
    "tap": "tap_instructions/small/7",
    "bsr": "bsr_instructions/large/1",
    "apb_port": "reg_write_read/small/2",
    "csr": "reg_busy_refused/small/4",
    "access": "engine_reset_pulse/small/14",
    "sequencer": "unit/sequencer",
    "clock_controller": "unit/clock_controller",
    "ring_generator": "lbist/small/20",
    "phase_shifter": "lbist/small/20",
    "compactor": "lbist/small/20",
    "misr": "lbist/small/20",
    "low_toggle": "lbist/small/28",
    "xmask": "x_sources/small/60",
    "watchdog_prescaler": "clock_fault_mode/small/185",
}

CONTROL_NAMES = re.compile(
    r"state|phase|count|busy|req|ack|done|enable|_en\b|_en_|valid|active|idle|pending|seen"
    r"|error|fault|start|stop|last|first|final|overrun|timeout|grant|flag|ready|pslverr"
    r"|open|raise|load|update|served|select|wait|armed|turn|_end\b|cycles|after_|status|locked"
    r"|reset|flush|issue|queued|take|capture|shift|settled|failed|highz|isolate|drive|mode"
    r"|complete|finish|owner|refused|cmd_|irq|_set|setup|begin_|abandon|cycle|pulses|watchdog"
    r"|serve|mapped|read_only|write|patterns|rotate|length|dp_ctrl|init_|lbist|zero|_oe\b|above"
    r"|index|ignored|safe|term_used"
)

STATEMENT = re.compile(
    r"^\s*(assign\s+\S.*=.*;"
    r"|(end\s+)?(else\s+)?if\s*\(.*"
    r"|[\w.\[\]:+\-]+\s*(<=|=)\s*[^=].*;"
    r"|return\s+.+;)\s*$"
)


def unit_of(path):
    name = os.path.basename(path)[len("clb_") : -len(".sv")]
    if name.startswith("bsr"):
        return "bsr"
    if name.startswith("access"):
        return "access"
    return name


# fault operators, each gives the changed line or None


def condition_span(line):
    match = re.match(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\(", line)
    if not match:
        return None
    depth = 0
    for index in range(match.end() - 1, len(line)):
        if line[index] == "(":
            depth += 1
        elif line[index] == ")":
            depth -= 1
            if depth == 0:
                return match.end(), index
    return None


def invert_condition(line, in_reset):
    span = condition_span(line)
    if span is None or in_reset or "rst" in line[span[0] : span[1]]:
        return None
    start, end = span
    return line[:start] + "!(" + line[start:end] + ")" + line[end:]


def swap_and_or(line, in_reset):
    match = re.search(r"&&|\|\|", line)
    if not match:
        return None
    other = "||" if match.group() == "&&" else "&&"
    return line[: match.start()] + other + line[match.end() :]


def swap_equality(line, in_reset):
    match = re.search(r"(?<![=!<>])(==|!=)(?!=)", line)
    if not match:
        return None
    other = "!=" if match.group() == "==" else "=="
    return line[: match.start()] + other + line[match.end() :]


def constant_by_one(line, in_reset):
    for match in re.finditer(r"(\d+)'([bdh])([0-9a-fA-F_]+)", line):
        width = int(match.group(1))
        base = {"b": 2, "d": 10, "h": 16}[match.group(2)]
        value = int(match.group(3).replace("_", ""), base)
        changed = value + 1 if value + 1 < (1 << width) else value - 1
        digits = {2: "{:b}", 10: "{:d}", 16: "{:x}"}[base].format(changed)
        text = "%d'%s%s" % (width, match.group(2), digits)
        return line[: match.start()] + text + line[match.end() :]
    assignment = re.search(r"(?<![=!<>])(<=|=)(?!=)", line)
    start = assignment.end() if assignment and condition_span(line) is None else 0
    match = re.compile(r"(?<=[-+*\[:]) ?(\d+)\b(?!')").search(line, start)
    if match:
        changed = str(int(match.group(1)) + 1)
        return line[: match.start(1)] + changed + line[match.end(1) :]
    return None


def stuck_at_zero(line, in_reset):
    match = re.match(r"^(\s*(?:assign\s+)?[\w.\[\]:+\-]+\s*(?:<=|=)\s*)([^;]+);", line)
    if not match or in_reset or re.fullmatch(r"'[01]|\d+'[bdh]\w+|[A-Z_0-9]+", match.group(2)):
        return None
    return match.group(1) + "'0;" + line[match.end() :]


def reset_value(line, in_reset):
    if not in_reset or "<=" not in line:
        return None
    match = re.search(r"'0|'1|1'b0|1'b1", line)
    if not match:
        return None
    swap = {"'0": "'1", "'1": "'0", "1'b0": "1'b1", "1'b1": "1'b0"}
    return line[: match.start()] + swap[match.group()] + line[match.end() :]


OPERAND = r"\s*[~!]?\s*(\w[\w.']*(\[[^\]]*\])*|\([^()]*\)|\{[^{}]*\})"


def drop_term(line, in_reset):
    match = re.search(r"(?<=[\w)\]}])\s*([\^&|])(?![&|=])" + OPERAND, line)
    if not match:
        return None
    return line[: match.start()] + line[match.end() :]


def swap_comparison(line, in_reset):
    if condition_span(line) is None and not line.lstrip().startswith("assign"):
        return None
    simple = r"(\w[\w.']*(?:\[[^\]]*\])*)"
    match = re.search(simple + r"\s*(<=|>=|<|>)\s*" + simple, line.split("=", 1)[-1])
    if not match:
        return None
    offset = len(line) - len(line.split("=", 1)[-1])
    left, operator, right = match.groups()
    text = "%s %s %s" % (right, operator, left)
    return line[: offset + match.start()] + text + line[offset + match.end() :]


def drop_negation(line, in_reset):
    match = re.search(r"[!~](?!=)(?=\s*[\w(])", line)
    if not match or in_reset:
        return None
    return line[: match.start()] + line[match.end() :]


OPERATORS = [
    invert_condition,
    swap_and_or,
    constant_by_one,
    swap_equality,
    drop_term,
    reset_value,
    swap_comparison,
    drop_negation,
    stuck_at_zero,
]


# candidate lines


def candidates(path):
    found = []
    in_header = in_checks = in_reset = False
    with open(path) as handle:
        lines = handle.read().split("\n")
    for number, raw in enumerate(lines, 1):
        code = raw.split("//", 1)[0].rstrip()
        stripped = code.strip()
        if stripped.startswith("module "):
            in_header = True
        if in_header:
            in_header = not stripped.startswith(");")
            continue
        if stripped.startswith("`ifndef SYNTHESIS"):
            in_checks = True
        if in_checks:
            in_checks = not stripped.startswith("`endif")
            continue
        if re.search(r"if\s*\(\s*!\s*\w*rst\w*\s*\)", stripped):
            in_reset = True
            continue
        if in_reset and re.match(r"end\b", stripped):
            in_reset = False
        if not STATEMENT.match(code) or "$" in code or ": g_" in code:
            continue
        if condition_span(code) is None and code.lstrip().startswith(("if", "else", "end")):
            continue
        changes = [op for op in OPERATORS if op(code, in_reset) is not None]
        if not changes:
            continue
        target = re.split(r"<=|=", stripped.replace("assign ", ""), maxsplit=1)[0]
        control = condition_span(code) is not None or bool(CONTROL_NAMES.search(target))
        found.append((path, number, "control" if control else "data", code, in_reset))
    return found


def bare(text):
    return " ".join(text.split("//", 1)[0].split())


def read_table(table=TABLE):
    rows = []
    if not os.path.exists(table):
        return rows
    with open(table) as handle:
        for line in handle:
            if line.startswith("#") or line.startswith("id\t") or not line.strip():
                continue
            row = dict(zip(COLUMNS, line.rstrip("\n").split("\t")))
            row["table"] = table
            rows.append(row)
    return rows


def read_tables():
    return read_table(TABLE) + read_table(HAND_TABLE)


def write_table(rows, table=TABLE):
    with open(table, "w") as handle:
        handle.write(NOTES[table] + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def draw(args):
    rows = read_table()
    taken = {(row["file"], bare(row["old"])) for row in rows}
    pools = {"control": [], "data": []}
    for name in sorted(os.listdir("rtl")):
        if name.endswith(".sv") and name not in SKIPPED_FILES:
            for entry in candidates(os.path.join("rtl", name)):
                if (entry[0], bare(entry[3])) not in taken:
                    pools[entry[2]].append(entry)

    # an id that left the table is never given again
    next_id = max([int(row["id"][1:]) for row in rows] + [args.first_id - 1]) + 1
    for kind, count in (("control", args.control), ("data", args.data)):
        listing = "".join("%d\n" % index for index in range(len(pools[kind])))
        picked = subprocess.run(
            ["shuf", "-n", str(count)], input=listing, capture_output=True, text=True, check=True
        ).stdout.split()
        for index in picked:
            path, number, _, code, in_reset = pools[kind][int(index)]
            changes = [op for op in OPERATORS if op(code, in_reset) is not None]
            operator = changes[(next_id - 1) % len(changes)]
            unit = unit_of(path)
            rows.append(
                dict(
                    id="m%02d" % next_id,
                    unit=unit,
                    file=path,
                    line=number,
                    kind=kind,
                    old=code.strip(),
                    new=operator(code, in_reset).strip(),
                    test=UNIT_TESTS[unit],
                    state="drawn",
                )
            )
            next_id += 1
    write_table(rows)
    print("%d rows in %s" % (len(rows), TABLE))
    return 0


# runs


def locate(row, root):
    with open(os.path.join(root, row["file"])) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    old = bare(row["old"])
    if number <= len(lines) and bare(lines[number - 1]) == old:
        return lines, number
    # the line moved or was realigned, take the nearest copy of its text
    matches = [i + 1 for i, text in enumerate(lines) if bare(text) == old]
    return lines, (min(matches, key=lambda match: abs(match - number)) if matches else None)


def prepare(directory, testbench, row=None):
    if os.path.exists(directory):
        shutil.rmtree(directory)
    os.makedirs(directory)
    shutil.copytree("rtl", os.path.join(directory, "rtl"))
    os.symlink(os.path.abspath(testbench), os.path.join(directory, "dv"))
    return row is None or mutate(row, directory)


def mutate(row, directory):
    lines, number = locate(row, ".")
    if number is None:
        return False
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    with open(os.path.join(directory, row["file"]), "w") as handle:
        handle.write("\n".join(lines))
    return True


def shell(command, directory, log_path, timeout):
    with open(log_path, "w") as log:
        log.write("$ " + command + "\n")
        log.flush()
        process = subprocess.Popen(
            command,
            shell=True,
            cwd=directory,
            stdout=log,
            stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL,
            start_new_session=True,
        )
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, 9)
            process.wait()
            return None


class Tests:
    def __init__(self, args):
        self.args = args
        self.top_level = {}
        for bench, tests_path, file_list, top in args.bench:
            for line in open(tests_path):
                fields = line.split("#", 1)[0].split()
                if len(fields) >= 3:
                    key = "/".join(fields[:3])
                    self.top_level[key] = (bench, file_list, top, fields[3:])
        self.units = {name: (file_list, top, command) for name, file_list, top, command in args.unit}

    def commands(self, test):
        if test.startswith("unit/"):
            file_list, top, command = self.units[test[len("unit/") :]]
            fields = dict(filelist=file_list, filedir=os.path.dirname(file_list), top=top)
            return self.args.sim_compile.format(**fields), command
        name, build, seed = test.split("/")
        _, file_list, top, plusargs = self.top_level[test]
        plusargs = plusargs + self.args.plusarg
        fields = dict(build=build, top=top, test=name, seed=seed, plusargs=" ".join(plusargs))
        fields["filelist"] = file_list.format(**fields)
        fields["filedir"] = os.path.dirname(fields["filelist"])
        fields["random_state"] = (
            self.args.random_state.format(**fields) if "+random_state" in plusargs else ""
        )
        return self.args.sim_compile.format(**fields), self.args.sim_run.format(**fields)

    def known(self, test):
        return test in self.top_level or test[len("unit/") :] in self.units


def run_one(name, row, test, tests, args):
    directory = os.path.join(args.out, name)
    if not prepare(directory, os.path.join(args.out, "dv"), row):
        return "line gone", 0.0
    compile_command, run_command = tests.commands(test)
    start = time.monotonic()
    compile_log = os.path.join(directory, "compile.log")
    code = shell(compile_command, directory, compile_log, args.compile_timeout)
    if code is None:
        return "compile timeout", time.monotonic() - start

    # The shell reports a compiler killed by a signal as 128 plus the signal number. Only a
    # compiler that stops on its own with an error means the row does not build.
    if code < 0 or code > 128:
        return "compile aborted", time.monotonic() - start
    if code != 0:
        return "no build", time.monotonic() - start

    log_path = os.path.join(directory, "run.log")
    code = shell(run_command, directory, log_path, args.timeout)
    seconds = time.monotonic() - start
    if code is None:
        return "timeout", seconds
    with open(log_path, errors="replace") as log:
        passed = code == 0 and any("TEST PASSED" in line for line in log)
    return ("passed" if passed else "failed"), seconds


def compile_errors(name, args, count=3):
    with open(os.path.join(args.out, name, "compile.log"), errors="replace") as log:
        lines = [line.rstrip() for line in log if not line.startswith("$ ") and line.strip()]
    errors = [line for line in lines if "error" in line.lower()]
    return (errors or lines[-count:])[:count]


def run(args):
    tests = Tests(args)
    tables = {"drawn": [TABLE], "hand": [HAND_TABLE], "all": [TABLE, HAND_TABLE]}[args.table]
    rows = [row for row in read_tables() if row["table"] in tables]
    rows = [row for row in rows if not args.only or row["id"] in args.only]
    if args.only and len(rows) != len(set(args.only)):
        print("FAIL  no row for %s" % " ".join(sorted(set(args.only) - {r["id"] for r in rows})))
        return 1
    for row in rows:
        if args.test:
            row["test"] = args.test
        if not tests.known(row["test"]):
            print("FAIL  %s names an unknown test %s" % (row["id"], row["test"]))
            return 1

    # Every run takes one copy of the testbench, so that an edit in the work tree during
    # the run cannot fail a mutant's build and pass its baseline.
    snapshot = os.path.join(args.out, "dv")
    if os.path.exists(snapshot):
        shutil.rmtree(snapshot)
    shutil.copytree("dv", snapshot, ignore=shutil.ignore_patterns("__pycache__"))

    # unmutated runs first, a mutant killed by a failing test proves nothing
    jobs = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for test in sorted({row["test"] for row in rows}):
            name = "baseline_" + test.replace("/", "_")
            jobs[test] = pool.submit(run_one, name, None, test, tests, args)
        baseline = {test: job.result()[0] for test, job in jobs.items()}
        results = {
            row["id"]: pool.submit(run_one, row["id"], row, row["test"], tests, args)
            for row in rows
            if baseline[row["test"]] == "passed"
        }

    failed_baselines = [test for test, result in baseline.items() if result != "passed"]
    for test in failed_baselines:
        print("FAIL  baseline %s %s" % (test, baseline[test]))
        if baseline[test] == "no build":
            for line in compile_errors("baseline_" + test.replace("/", "_"), args):
                print("      " + line)

    counts = {TABLE: {}, HAND_TABLE: {}}
    open_survivors = waived = hand_open = unfinished = 0
    for row in rows:
        outcome = results[row["id"]].result()[0] if row["id"] in results else "baseline failed"
        seconds = results[row["id"]].result()[1] if row["id"] in results else 0.0
        state = {"failed": "killed", "passed": "survived"}.get(outcome, outcome)
        proof = row["state"].split()[0].rstrip(":") if row["state"] else ""
        if proof == "equivalent" and not os.path.exists("dv/equivalence/%s.eqy" % row["id"]):
            proof = "unproved"
        hand = row["table"] == HAND_TABLE
        unfinished += state in UNFINISHED
        if state != "killed" and proof in ("equivalent", "waived") and not hand:
            label = proof
            waived += proof == "waived"
        else:
            label = state
            if hand:
                hand_open += state != "killed"
            else:
                open_survivors += state in ("survived", "timeout", "baseline failed") + UNFINISHED
        counts[row["table"]][label] = counts[row["table"]].get(label, 0) + 1
        print(
            "%-10s %s %-16s %-28s %5.1f s  %s"
            % (label.upper(), row["id"], row["unit"], row["test"], seconds, row["new"])
        )
        if state == "no build":
            for line in compile_errors(row["id"], args):
                print("      " + line)
        if args.update and (hand or proof not in ("equivalent", "waived")):
            row["state"] = state
        if args.update and state != "line gone":
            row["line"] = locate(row, ".")[1]

    # hand-chosen rows stay in their table whatever their outcome
    if args.update:
        updated = {row["id"]: row for row in rows}
        for table in (TABLE, HAND_TABLE):
            kept = [updated.get(row["id"], row) for row in read_table(table)]
            if table == TABLE:
                kept = [row for row in kept if row["state"] not in ("no build", "line gone")]
            write_table(kept, table)

    for table, title in ((TABLE, "mutants"), (HAND_TABLE, "hand-chosen")):
        run_count = sum(counts[table].values())
        if run_count:
            summary = ", ".join(
                "%d %s" % (count, label) for label, count in sorted(counts[table].items())
            )
            print("%s: %d run, %s" % (title, run_count, summary))
    failed = False
    if unfinished:
        print("mutants: FAILED, %d rows without a finished compile" % unfinished)
        failed = True
    if failed_baselines or open_survivors or waived > 2:
        print("mutants: FAILED, %d survivors without proof or waiver" % open_survivors)
        failed = True
    if hand_open:
        print("hand-chosen: FAILED, %d not killed" % hand_open)
        failed = True
    return 1 if failed else 0


def apply(args):
    rows = {row["id"]: row for row in read_tables()}
    if args.id not in rows:
        print("FAIL  no row %s" % args.id)
        return 1
    row = rows[args.id]
    if os.path.exists(args.directory):
        shutil.rmtree(args.directory)
    shutil.copytree("rtl", os.path.join(args.directory, "rtl"))
    if not mutate(row, args.directory):
        print("FAIL  %s: its line is gone" % row["id"])
        return 1
    return 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)

    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--control", type=int, default=15)
    draw_parser.add_argument("--data", type=int, default=15)
    draw_parser.add_argument("--first-id", type=int, default=1)

    run_parser = commands.add_parser("run")
    run_parser.add_argument("--out", default="build/mutants")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count())
    run_parser.add_argument("--timeout", type=int, default=300)
    run_parser.add_argument("--compile-timeout", type=int, default=600)
    run_parser.add_argument("--bench", nargs=4, action="append", default=[])
    run_parser.add_argument("--unit", nargs=4, action="append", default=[])
    run_parser.add_argument("--sim-compile", required=True)
    run_parser.add_argument("--sim-run", required=True)
    run_parser.add_argument("--random-state", default="")
    run_parser.add_argument("--table", choices=["drawn", "hand", "all"], default="all")
    run_parser.add_argument("--only", nargs="*", help="run only these rows of either table")
    run_parser.add_argument("--test", help="run the chosen rows against this test instead")
    run_parser.add_argument("--update", action="store_true")
    run_parser.add_argument(
        "--plusarg", action="append", default=[], help="add to every top-level run, baseline too"
    )

    apply_parser = commands.add_parser(
        "apply", help="write a copy of rtl/ with one mutant of either table"
    )
    apply_parser.add_argument("id")
    apply_parser.add_argument("directory")

    args = parser.parse_args()
    os.chdir(os.path.dirname(os.path.abspath(__file__)) + "/..")
    return {"draw": draw, "run": run, "apply": apply}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
