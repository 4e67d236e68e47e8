#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

# guesses for jobs without a recorded duration, in seconds
DEFAULT_SECONDS = {"compile": 300.0, "check": 60.0, "command": 60.0, "test": 10.0}


def read_list(path):
    entries = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                entries.append(line)
    return entries


def read_known_failures(path):
    if not os.path.exists(path):
        return {}
    known = {}
    for line in read_list(path):
        name, _, reason = line.partition(" ")
        known[name] = reason.strip()
    return known


def read_durations(path):
    durations = {}
    if os.path.exists(path):
        for line in read_list(path):
            seconds, _, name = line.partition(" ")
            durations[name] = float(seconds)
    return durations


def write_durations(path, durations):
    with open(path, "w") as handle:
        for name in sorted(durations):
            handle.write("%.1f %s\n" % (durations[name], name))


def run_command(command, log_path, timeout, niceness=0):
    os.makedirs(os.path.dirname(log_path), exist_ok=True)
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write("$ " + command + "\n")
        log.flush()
        process = subprocess.Popen(
            command,
            shell=True,
            stdout=log,
            stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL,
            start_new_session=True,
            preexec_fn=(lambda: os.nice(niceness)) if niceness else None,
        )
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            # kill the whole process group, simulators fork compilers
            os.killpg(process.pid, 9)
            process.wait()
            code = None
    return code, time.monotonic() - start


def log_has_pass(log_path):
    with open(log_path, errors="replace") as log:
        return any("TEST PASSED" in line for line in log)


class Job:
    def __init__(self, name, command, log_path, kind, needs_pass_line=True, after=None):
        self.name = name
        self.command = command
        self.log_path = log_path
        self.kind = kind
        self.needs_pass_line = needs_pass_line
        self.after = after
        self.test_name = name
        self.result = None
        self.detail = ""
        self.seconds = None
        self.timeout = None


def execute(job, timeout, compile_timeout=None):
    if job.after is not None and job.after.result != "ok":
        job.result = "failed"
        job.detail = "compile failed, see " + job.after.log_path
        return job
    # compiles hold up every run of their testbench, so they get the processor first
    niceness = 0 if job.kind == "compile" else 5
    # compiles and whole steps such as the proofs are not single tests
    if job.kind in ("compile", "command") and compile_timeout:
        timeout = compile_timeout
    job.timeout = timeout
    code, job.seconds = run_command(job.command, job.log_path, timeout, niceness)
    if code is None:
        job.detail = "timed out after %d s" % timeout
    elif code != 0:
        job.detail = "exit code %d" % code
    elif job.needs_pass_line and not log_has_pass(job.log_path):
        job.detail = "no TEST PASSED line"
    job.result = "ok" if not job.detail else "failed"
    job.detail = job.detail or "%.1f s" % job.seconds
    return job


def run_pool(jobs, workers, timeout, compile_timeout, durations):
    # start the job with the longest chain of work behind it first, a compile
    # counting the longest run that waits for it
    def estimate(job):
        return durations.get(job.name, DEFAULT_SECONDS[job.kind])

    longest_after = {}
    for job in jobs:
        if job.after is not None:
            longest_after[job.after] = max(longest_after.get(job.after, 0.0), estimate(job))
    priority = {job: estimate(job) + longest_after.get(job, 0.0) for job in jobs}

    waiting = sorted(jobs, key=lambda job: -priority[job])
    running = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        while waiting or running:
            for job in list(waiting):
                if len(running) == workers:
                    break
                if job.after is None or job.after.result is not None:
                    waiting.remove(job)
                    running[pool.submit(execute, job, timeout, compile_timeout)] = job
            done, _ = concurrent.futures.wait(
                running, return_when=concurrent.futures.FIRST_COMPLETED
            )
            for future in done:
                yield future.result()
                del running[future]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/test")
    parser.add_argument(
        "--bench",
        nargs=4,
        action="append",
        default=[],
        metavar=("NAME", "TESTS", "FILE_LIST", "TOP"),
    )
    parser.add_argument("--known", default="dv/known_failures.list")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--compile-timeout", type=int, default=1800)
    parser.add_argument("--builds", default="large small")
    parser.add_argument(
        "--simulator",
        nargs=4,
        action="append",
        default=[],
        metavar=("NAME", "COMPILE", "RUN", "RANDOM_STATE"),
    )
    parser.add_argument(
        "--check", nargs=2, action="append", default=[], metavar=("NAME", "COMMAND")
    )
    parser.add_argument(
        "--command", nargs=2, action="append", default=[], metavar=("NAME", "COMMAND")
    )
    parser.add_argument(
        "--after", nargs=2, action="append", default=[], metavar=("NAME", "COMMAND")
    )
    parser.add_argument("--only", default="", metavar="REGEX")
    args = parser.parse_args()
    only = re.compile(args.only) if args.only else None

    known = read_known_failures(args.known)
    builds = args.builds.split()
    missing = []
    os.makedirs(args.out, exist_ok=True)
    results_path = os.path.join(args.out, "results.txt")
    durations_path = os.path.join(args.out, "durations.txt")
    if os.path.exists(results_path):
        os.remove(results_path)
    durations = read_durations(durations_path)

    # top-level tests
    tests = []
    for bench, tests_path, _, _ in args.bench:
        if not os.path.exists(tests_path):
            missing.append((tests_path, "missing"))
            continue
        for line in read_list(tests_path):
            fields = line.split()
            if len(fields) < 3 or fields[1] not in builds:
                missing.append((line, "malformed line in " + tests_path))
                continue
            tests.append((bench, fields[0], fields[1], fields[2], " ".join(fields[3:])))

    compile_jobs = {}
    run_jobs = []
    for name, compile_template, run_template, random_state in args.simulator:
        for bench, _, file_list, top in args.bench:
            for build in builds:
                fields = dict(bench=bench, build=build, top=top)
                fields["filelist"] = file_list.format(**fields)
                fields["filedir"] = os.path.dirname(fields["filelist"]) or "."
                compile_jobs[(name, bench, build)] = Job(
                    "compile/%s/%s/%s" % (name, bench, build),
                    compile_template.format(**fields),
                    os.path.join(args.out, name, bench, build, "compile.log"),
                    "compile",
                    needs_pass_line=False,
                )
        for bench, test, build, seed, plusargs in tests:
            top, file_list = [(t, f) for b, _, f, t in args.bench if b == bench][0]
            job_name = "%s/%s/%s/%s" % (test, build, name, seed)
            fields = dict(bench=bench, build=build, top=top, test=test, seed=seed)
            fields["filelist"] = file_list.format(**fields)
            fields["filedir"] = os.path.dirname(fields["filelist"]) or "."
            fields["plusargs"] = plusargs
            fields["id"] = job_name.replace("/", "_")
            fields["random_state"] = (
                random_state.format(**fields) if "+random_state" in plusargs.split() else ""
            )
            job = Job(
                job_name,
                run_template.format(**fields),
                os.path.join(args.out, name, bench, build, "%s_%s.log" % (test, seed)),
                "test",
                after=compile_jobs[(name, bench, build)],
            )
            job.test_name = test
            run_jobs.append(job)

    # other checks
    for name, command in args.check:
        run_jobs.append(Job(name, command, os.path.join(args.out, name + ".log"), "check"))
    for name, command in args.command:
        run_jobs.append(
            Job(
                name,
                command,
                os.path.join(args.out, name + ".log"),
                "command",
                needs_pass_line=False,
            )
        )
    after_jobs = [
        Job(name, command, os.path.join(args.out, name + ".log"), "command", needs_pass_line=False)
        for name, command in args.after
    ]

    # a subset of the runs, with only the compiles that they need
    if only:
        run_jobs = [job for job in run_jobs if only.search(job.name)]
        after_jobs = [job for job in after_jobs if only.search(job.name)]
        needed = {job.after for job in run_jobs if job.after is not None}
        compile_jobs = {key: job for key, job in compile_jobs.items() if job in needed}
        missing = [entry for entry in missing if only.search(entry[0])]
        if not run_jobs and not after_jobs:
            print("no run matches --only %s" % args.only)
            print("0 passed, 1 failed")
            return 1

    counts = {"passed": 0, "failed": 0, "known": 0}
    results = []

    def report(job):
        if job.seconds is not None:
            durations[job.name] = job.seconds
        if job.kind == "compile":
            label = "BUILT" if job.result == "ok" else "FAIL "
            print("%s %-40s %s" % (label, job.name, job.detail), flush=True)
            return
        if job.result == "ok":
            counts["passed"] += 1
            status = "pass"
            note = " (listed as known failure)" if job.test_name in known else ""
            print("PASS  %-40s %s%s" % (job.name, job.detail, note), flush=True)
        elif job.test_name in known:
            counts["known"] += 1
            status = "known"
            print(
                "KNOWN %-40s %s: %s" % (job.name, job.detail, known[job.test_name]),
                flush=True,
            )
        else:
            counts["failed"] += 1
            status = "fail"
            print("FAIL  %-40s %s" % (job.name, job.detail), flush=True)
        if job.kind != "command":
            results.append("%s %s\n" % (status, job.name))

    start = time.monotonic()
    jobs = list(compile_jobs.values()) + run_jobs
    for job in run_pool(jobs, args.jobs, args.timeout, args.compile_timeout, durations):
        report(job)
    for what, why in missing:
        counts["failed"] += 1
        results.append("fail %s\n" % what.split()[0])
        print("FAIL  %-40s %s" % (what, why), flush=True)
    write_durations(durations_path, durations)
    with open(results_path, "w") as handle:
        handle.writelines(results)
    print("tests took %.0f s" % (time.monotonic() - start), flush=True)

    # runs that leave less than two thirds of the time-out as margin
    for job in run_jobs:
        if job.seconds is not None and job.seconds > job.timeout / 3:
            print("SLOW  %-40s %.0f s of %d s" % (job.name, job.seconds, job.timeout), flush=True)

    # commands that read the results of the others, one at a time
    for job in after_jobs:
        report(execute(job, args.timeout))

    if counts["known"]:
        print("%d known failures, not counted" % counts["known"])
    print("%d passed, %d failed" % (counts["passed"], counts["failed"]))
    return 1 if counts["failed"] or not counts["passed"] else 0


if __name__ == "__main__":
    sys.exit(main())
