#!/usr/bin/env python3
# Regression runner

import argparse
import csv
import heapq
import os
import queue
import re
import shlex
import subprocess
import sys
import threading
import time


def read_cases(path):
    cases = []
    with open(path) as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if words:
                seed = int(words[1]) if len(words) > 1 else 1
                cases.append((words[0], seed, set(words[2:])))
    return cases


def read_known(path):
    known = {}
    if path and os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    pattern, _, reason = line.partition(" ")
                    known[pattern] = reason.strip()
    return known


def known_reason(known, suite, test, seed):
    for key in (f"{suite}/{test}/{seed}", f"{suite}/{test}", f"{test}/{seed}", test):
        if key in known:
            return known[key]
    return None


def last_error(log_path):
    try:
        with open(log_path, errors="replace") as handle:
            lines = handle.read().splitlines()
    except OSError:
        return "no log"
    for line in lines:
        if "ERROR" in line or "%Error" in line or "FAILED" in line or "Assertion" in line:
            return line.strip()[:200]
    return lines[-1].strip()[:200] if lines else "empty log"


def read_times(path):
    """CPU seconds of earlier runs, keyed by suite/test/seed."""
    times = {}
    if path and os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                words = line.split("#", 1)[0].split()
                if len(words) == 2:
                    times[words[0]] = float(words[1])
    return times


def write_times(path, measured, known):
    """Merge this run's CPU seconds into the table, keeping rows of runs that did not take place."""
    table = dict(known)
    table.update(measured)
    with open(path, "w") as handle:
        handle.write("# CPU seconds of each run of make regression, written by\n"
                     "# scripts/run_tests.py --record. Longer runs start first, and a run not\n"
                     "# listed here counts as long as the longest listed run of its suite.\n")
        for key, seconds in sorted(table.items(), key=lambda item: (-item[1], item[0])):
            handle.write(f"{key} {seconds:.1f}\n")


def record_log(args):
    """Take the CPU times of the passing runs of a regression log, which may be cut short."""
    pattern = re.compile(r"^PASS  (\S+) seed (\d+) \(\d+ s, (\d+) s CPU\)")
    measured = {}
    with open(args.record_log, errors="replace") as handle:
        for line in handle:
            found = pattern.match(line)
            if found:
                measured[f"{found.group(1)}/{found.group(2)}"] = float(found.group(3))
    if not measured or not args.record:
        print(f"run_tests: no passing run in {args.record_log}, or no --record file")
        return 2
    write_times(args.record, measured, read_times(args.times))
    print(f"run_tests: {len(measured)} run times from {args.record_log} written to {args.record}")
    return 0


def select_runs(jobs, args):
    """Keep the runs of the CI list. Every run of the suites must be in the CI list or in the
    deferred list, and never in both, so that a new test is placed on purpose. Return the kept
    jobs, or None after printing what is wrong."""
    def listed(path):
        runs = []
        for test, seed, suites in read_cases(path):
            if not suites:
                print(f"run_tests: {path} lists {test} seed {seed} without its suites")
                return None
            runs += [f"{suite}/{test}/{seed}" for suite in sorted(suites)]
        return runs

    chosen = listed(args.select)
    deferred = listed(args.deferred) if args.deferred else []
    if chosen is None or deferred is None:
        return None
    every = {f"{job[0]}/{job[1]}/{job[2]}": job for job in jobs}
    problems = []
    for path, runs in ((args.select, chosen), (args.deferred, deferred)):
        problems += [f"{path} names {run}, which no suite list holds" for run in runs if run not in every]
        problems += [f"{path} names {run} twice" for run in sorted(set(run for run in runs if runs.count(run) > 1))]
    problems += [f"{run} is in both {args.select} and {args.deferred}" for run in sorted(set(chosen) & set(deferred))]
    if args.deferred:
        placed = set(chosen) | set(deferred)
        problems += [f"{run} is in neither {args.select} nor {args.deferred}" for run in every if run not in placed]

    # Every test keeps a run in CI, and so does every mutant row's test
    selected = set(chosen)
    kept = [job for run, job in every.items() if run in selected]
    names = {job[1] for job in kept}
    problems += [f"test {name} has no run in {args.select}"
                 for name in sorted({job[1] for job in jobs} - names)]
    if args.mutants:
        with open(args.mutants, newline="") as handle:
            for row in csv.DictReader(handle):
                test, _, seed = row["test"].partition("/")
                run = (f"unit/{test[len('unit:'):]}" if test.startswith("unit:") else f"small/{test}") + f"/{seed or 1}"
                if run not in selected:
                    problems.append(f"mutant row {row['id']} is killed by {run}, which is not in {args.select}")
    for problem in problems:
        print(f"run_tests: {problem}")
    if problems:
        return None
    print(f"CI list {args.select}: {len(kept)} of {len(jobs)} runs, "
          f"{len(jobs) - len(kept)} left to make regression", flush=True)
    return kept


def run_measured(command, log, timeout, shell=False):
    """Run a command; return its exit status (or "timeout") and the CPU seconds of it and its
    children, so that the figures hold on a loaded machine."""
    try:
        process = subprocess.Popen(command, shell=shell, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
    except OSError as error:
        log.write(f"run_tests: cannot start: {error}\n")
        return "not started", 0.0
    expired = threading.Event()

    def stop():
        expired.set()
        try:
            os.killpg(process.pid, 9)
        except OSError:
            pass

    timer = threading.Timer(timeout, stop) if timeout else None
    if timer:
        timer.start()
    _, status, usage = os.wait4(process.pid, 0)
    if timer:
        timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    code = "timeout" if expired.is_set() else process.returncode
    return code, usage.ru_utime + usage.ru_stime


def run_one(job, logs, timeout):
    suite, test, seed, template = job
    log_base = os.path.join(logs, f"{suite}.{test}.{seed}")
    command = template.format(test=test, seed=seed, log=log_base)
    start = time.time()
    with open(log_base + ".log", "w") as log:
        log.write(command + "\n")
        log.flush()
        code, cpu = run_measured(shlex.split(command), log, timeout)
        if code == "timeout":
            log.write("run_tests: timeout\n")
    with open(log_base + ".log", errors="replace") as log:
        passed = code == 0 and "TEST PASSED" in log.read()
    return job, passed, time.time() - start, cpu, log_base + ".log"


def run_single(args):
    """Build, then run one test; 0 passes, 1 fails, 2 for anything else."""
    test, _, seed = args.single.partition("/")
    if not test or not args.template:
        print("run_tests: --single needs test/seed and a command template")
        return 2
    os.makedirs(args.logs, exist_ok=True)
    build_log = os.path.join(args.logs, "build.log")
    with open(build_log, "w") as log:
        built = subprocess.run(args.build_command, shell=True, stdout=log, stderr=subprocess.STDOUT,
                               stdin=subprocess.DEVNULL).returncode == 0
    if not built:
        print(f"run_tests: build failed, see {build_log}")
        return 2

    job = ("single", test, int(seed or 1), args.template[0])
    _, passed, seconds, _, log_path = run_one(job, args.logs, args.timeout)
    with open(log_path, errors="replace") as log:
        text = log.read()
    if passed:
        print(f"PASS  {test} seed {job[2]} ({seconds:.0f} s)")
        return 0
    if "TEST FAILED" in text or "%Error" in text or "Assertion" in text or "timeout" in text:
        print(f"FAIL  {test} seed {job[2]}: {last_error(log_path)}")
        return 1
    print(f"run_tests: {test} seed {job[2]} did not run, see {log_path}")
    return 2


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--suite", nargs=3, action="append", default=[],
                        metavar=("NAME", "CASES", "COMMAND"),
                        help="command template with {test}, {seed} and {log}")
    parser.add_argument("--build", nargs=2, action="append", default=[], metavar=("NAME", "COMMAND"),
                        help="command that builds the testbench of suite NAME and of suites NAME-*")
    parser.add_argument("--build-of", nargs=2, action="append", default=[], metavar=("SUITE", "BUILD"),
                        help="suite SUITE runs on the testbench of build BUILD")
    parser.add_argument("--known", help="known-failing list")
    parser.add_argument("--logs", default="build/logs")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--only", help="run only this test")
    parser.add_argument("--select", help="case list, every line naming its suites, of the runs to keep")
    parser.add_argument("--deferred", help="case list of the runs that --select leaves out")
    parser.add_argument("--mutants", help="mutant table whose every test must be kept by --select")
    parser.add_argument("--times", help="table of CPU seconds per run, which sets the start order")
    parser.add_argument("--record", help="write this run's CPU seconds, merged with --times, here")
    parser.add_argument("--single", help="build and run one test, given as test/seed")
    parser.add_argument("--build-command", help="command that builds the simulator for --single")
    parser.add_argument("template", nargs="*", help="command template for --single")
    parser.add_argument("--record-log", help="write --record from the PASS lines of a regression log and stop")
    args = parser.parse_args()
    if args.single is not None:
        return run_single(args)
    if args.record_log:
        return record_log(args)

    os.makedirs(args.logs, exist_ok=True)
    known = read_known(args.known)
    jobs = []
    for name, cases, template in args.suite:
        for test, seed, suites in read_cases(cases):
            if suites and name not in suites:
                continue
            jobs.append((name, test, seed, template))
    if args.select:
        jobs = select_runs(jobs, args)
        if jobs is None:
            return 2
    if args.only is not None:
        jobs = [job for job in jobs if job[1] == args.only]
    builds = dict(args.build)
    print(f"running {len(jobs)} tests on {args.jobs} jobs", flush=True)

    chosen = dict(args.build_of)
    for suite, name in chosen.items():
        if name not in builds:
            print(f"run_tests: suite {suite} runs on build {name}, which has no --build")
            return 2

    def build_of(suite):
        if suite in chosen:
            return chosen[suite]
        for name in builds:
            if suite == name or suite.startswith(name + "-"):
                return name
        return None

    build_cpu = {}

    def run_build(name):
        start = time.time()
        log_path = os.path.join(args.logs, f"build.{name}.log")
        with open(log_path, "w") as log:
            code, cpu = run_measured(builds[name], log, None, shell=True)
        build_cpu[name] = cpu
        print(f"{'BUILT' if code == 0 else 'FAIL '} {name} testbench ({time.time() - start:.0f} s, "
              f"{cpu:.0f} s CPU)", flush=True)
        return code == 0

    # Tests without a build start at once while the builds run beside them. A free job takes the
    # ready test with the most CPU time in the table of earlier runs, so that the long tests of a
    # build that finishes late (the large one) go ahead of short ones queued before them. Ties go
    # to the earliest suite, then the earliest line of its list.
    passed = failed = expected = 0
    unexpected_passes = []
    times = []
    measured = {}
    start = time.time()
    suite_rank = {name: index for index, (name, _, _) in enumerate(args.suite)}
    earlier = read_times(args.times)
    ready = []
    ready_lock = threading.Condition()
    results = queue.Queue()
    pending = [len(builds)]

    # A test missing from the table counts as long as the longest listed test of its suite, so
    # that it starts early without going ahead of a long test listed before it
    longest = {}
    for key, seconds in earlier.items():
        suite = key.split("/", 1)[0]
        longest[suite] = max(longest.get(suite, 0.0), seconds)

    def expected_seconds(job):
        return earlier.get(f"{job[0]}/{job[1]}/{job[2]}", longest.get(job[0], float("inf")))

    unmeasured = [f"{job[0]}/{job[1]}/{job[2]}" for job in jobs if f"{job[0]}/{job[1]}/{job[2]}" not in earlier]
    if args.times and unmeasured:
        print(f"{len(unmeasured)} tests have no time in {args.times} and start early: "
              + ", ".join(unmeasured[:8]) + (" and more" if len(unmeasured) > 8 else ""), flush=True)

    def make_ready(batch):
        with ready_lock:
            for job in batch:
                heapq.heappush(ready, (-expected_seconds(job), suite_rank[job[0]], jobs.index(job), job))
            ready_lock.notify_all()

    def worker():
        while True:
            with ready_lock:
                while not ready and pending[0]:
                    ready_lock.wait()
                if not ready:
                    return
                job = heapq.heappop(ready)[-1]
            results.put(run_one(job, args.logs, args.timeout))

    def build_and_release(name):
        waiting = [job for job in jobs if build_of(job[0]) == name]
        if run_build(name):
            make_ready(waiting)
        else:
            for suite, test, seed, _ in waiting:
                results.put(((suite, test, seed, None), None, 0.0, 0.0,
                             os.path.join(args.logs, f"build.{name}.log")))
        with ready_lock:
            pending[0] -= 1
            ready_lock.notify_all()

    make_ready([job for job in jobs if build_of(job[0]) is None])
    threads = [threading.Thread(target=build_and_release, args=(name,)) for name in builds]
    threads += [threading.Thread(target=worker) for _ in range(args.jobs)]
    for thread in threads:
        thread.start()
    for _ in range(len(jobs)):
        (suite, test, seed, _), ok, seconds, cpu, log = results.get()
        if ok is None:
            failed += 1
            print(f"FAIL  {suite}/{test} seed {seed}: its testbench did not build, see {log}", flush=True)
            continue
        times.append((cpu, f"{suite}/{test}/{seed}"))
        measured[f"{suite}/{test}/{seed}"] = cpu
        reason = known_reason(known, suite, test, seed)
        label = f"{suite}/{test} seed {seed} ({seconds:.0f} s, {cpu:.0f} s CPU)"
        if ok:
            passed += 1
            print(f"PASS  {label}", flush=True)
            if reason is not None:
                unexpected_passes.append(f"{suite}/{test}/{seed}")
        elif reason is not None:
            expected += 1
            print(f"KNOWN {label}: {reason}", flush=True)
        else:
            failed += 1
            print(f"FAIL  {label}: {last_error(log)}", flush=True)
            print(f"      log {log}", flush=True)
    for thread in threads:
        thread.join()

    slowest = ", ".join(f"{name} {seconds:.0f} s" for seconds, name in sorted(times, reverse=True)[:5])
    print(f"regression took {time.time() - start:.0f} s, with {sum(cpu for cpu, _ in times):.0f} s CPU in tests "
          f"and {sum(build_cpu.values()):.0f} s CPU in top-level builds; most CPU: {slowest}")
    if args.record:
        write_times(args.record, measured, earlier)
        print(f"run times written to {args.record}")
    if expected:
        print(f"{expected} known failing, listed in {args.known}")
    for name in unexpected_passes:
        print(f"{name} passed but is listed as known failing")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
