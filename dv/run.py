#!/usr/bin/env python3
"""Compile and run the testbenches, run lint and elaboration, and count the results."""

import argparse
import atexit
import collections
import concurrent.futures
import fnmatch
import heapq
import importlib.util
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
CASES = ROOT / "dv" / "tests" / "cases"
KNOWN = CASES / "known_failures.list"

# Modules stay separate classes (-fno-inline) and the C++ is compiled as 24 groups of files
# rather than one group per build job, so a mutant rebuild recompiles only the group holding the
# module it touches and ccache serves the rest (about 45 s against 280 s for a top-level bench).
# -O1 compiles in about half the time of Verilator's default -Os and simulates as fast.
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique", "-O2", "-fno-inline", "--output-groups", "24",
    "-MAKEFLAGS", "OPT_FAST=-O1 OPT_GLOBAL=-O1",
]
# the exclusions of dv/tb/coverage.vlt carry their reasons
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "dv/tb/coverage.vlt"]
# The full-size bench builds without coverage, because the counters of its 1,024 collar instances
# make its C++ about a fifth larger, and the boot it checks also runs on the small configuration.
UNCOVERED = {"top_fullsize_full"}
# The full-size bench of make boot-full (about 25 CPU minutes to build) takes up to half the slots
# for its C++ compile on six or more, and its tests, each over 20 minutes on a loaded machine, go
# ahead of any other test.
LONG_POLE = {"top_fullsize_full"}
LONG_POLE_MIN_SLOTS = 6
TEST_TIMEOUT = 900
BUILD_TIMEOUT = 3600
COVERAGE_MIN = 90.0


def read_list(path):
    entries = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            entries.append(line.split())
    return entries


# process groups of the jobs now running
LIVE_GROUPS = set()
LIVE_LOCK = threading.Lock()


def kill_group(pgid):
    try:
        os.killpg(pgid, signal.SIGKILL)
    except ProcessLookupError:
        pass


def kill_live_groups():
    with LIVE_LOCK:
        for pgid in list(LIVE_GROUPS):
            kill_group(pgid)


# Each job runs in its own process group, so a time-out stops the compilers, simulators and tools
# under it as well. That also keeps the terminal's Ctrl-C from them, so the driver kills the groups
# on its way out.
def run(cmd, log, timeout, cwd=ROOT, env=None):
    start = time.time()
    with open(log, "w") as out:
        proc = subprocess.Popen(cmd, cwd=cwd, stdout=out, stderr=subprocess.STDOUT, env=env, start_new_session=True)
        with LIVE_LOCK:
            LIVE_GROUPS.add(proc.pid)
        try:
            code = proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            kill_group(proc.pid)
            proc.wait()
            out.write(f"\nTIMEOUT after {timeout} s\n")
            code = -1
        except BaseException:
            kill_group(proc.pid)
            raise
        finally:
            with LIVE_LOCK:
                LIVE_GROUPS.discard(proc.pid)
    return code, time.time() - start


def benches(suite=""):
    """Yield (name, file list, top module, extra args, test list)."""
    for unit in sorted((ROOT / "dv" / "unit").glob("*/files.f")) if not suite else []:
        name = unit.parent.name
        tests_file = unit.parent / "tests.list"
        tests = read_list(tests_file) if tests_file.exists() else [[name]]
        yield f"unit_{name}", unit, f"tb_{name}", [], tests
    tb_files = ROOT / "dv" / "tb" / "files.f"
    for config in sorted((ROOT / "dv" / "tb" / "configs").glob("*.args")):
        name = config.stem
        tests_file = CASES / (f"{name}.{suite}.list" if suite else f"{name}.list")
        if not tb_files.exists() or not tests_file.exists():
            continue
        extra = config.read_text().split()
        yield f"top_{name}", tb_files, "tb_top", extra, read_list(tests_file)


def compile_bench(build, name, files, top, extra, threads, coverage=False, timeout=BUILD_TIMEOUT):
    mdir = build / name
    mdir.mkdir(parents=True, exist_ok=True)
    flags = VERILATOR_FLAGS + (COVERAGE_FLAGS if coverage else [])
    # configuration arguments come first: they name the RTL file list that the testbench packages need
    cmd = ["verilator", *flags, "-j", str(threads), "--build-jobs", str(threads),
           "-Mdir", str(mdir), "-o", "sim", "--top-module", top, *extra, "-f", str(files.relative_to(ROOT))]
    env = dict(os.environ)
    if shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"

    # A configuration's pre-build step (configs/<name>.pre, run with the bench folder and the
    # thread count) may write extra Verilator arguments to pre.args in the bench folder.
    pre = ROOT / "dv" / "tb" / "configs" / f"{name.removeprefix('top_')}.pre"
    pre_secs = 0.0
    if pre.exists():
        (mdir / "pre.args").unlink(missing_ok=True)
        code, pre_secs = run(["bash", str(pre), str(mdir), str(threads)], mdir / "pre.log", timeout, env=env)
        if code != 0:
            return name, False, pre_secs
        if (mdir / "pre.args").exists():
            cmd += ["-f", str(mdir / "pre.args")]
    code, secs = run(cmd, mdir / "compile.log", timeout, env=env)
    ok = code == 0 and (mdir / "sim").exists()
    # Objects are dropped once the simulator is linked, because the compiler cache keeps them for
    # the next build and a run of every bench and mutant otherwise takes over 15 GB.
    for item in [*mdir.glob("*.o"), *mdir.glob("*.a")] if ok else []:
        item.unlink()
    return name, ok, secs + pre_secs


def run_test(build, bench, test, timeout=TEST_TIMEOUT, coverage=False):
    name, *plusargs = test
    seed = "1"
    for arg in plusargs:
        if arg.startswith("+seed="):
            seed = arg.split("=", 1)[1]
    log = build / bench / f"{name}.log"
    cmd = [str(build / bench / "sim"), "+verilator+rand+reset+2", f"+verilator+seed+{seed}", *plusargs]
    if coverage:
        cmd.append(f"+verilator+coverage+file+{build / bench / name}.cov.dat")
    code, secs = run(cmd, log, timeout)
    text = log.read_text(errors="replace")
    passed = code == 0 and re.search(r"^TEST PASSED", text, re.M) and not re.search(
        r"^TEST FAILED|%Error|Assertion failed", text, re.M)
    return f"{bench}/{name}", bool(passed), secs, log


# JOB SLOTS
PRIORITY_FIRST, PRIORITY_BUILD, PRIORITY_LONG_TEST, PRIORITY_MUTANT, PRIORITY_TEST = range(5)


def done_future(value):
    future = concurrent.futures.Future()
    future.set_result(value)
    return future


class Scheduler:
    """Runs queued jobs in priority order, one slot per thread."""

    def __init__(self, slots):
        self.slots = slots
        self.free = slots
        self.queue = []
        self.count = 0
        self.stopping = False
        self.cond = threading.Condition()
        self.workers = [threading.Thread(target=self.work, daemon=True) for _ in range(slots)]

    def start(self):
        for worker in self.workers:
            worker.start()

    def submit(self, priority, function, *args, threads=None, claim=False):
        """A job that names its threads is called with the number it got as its first argument.
        A claiming job takes up to that number of free slots even while other jobs are queued."""
        future = concurrent.futures.Future()
        with self.cond:
            self.count += 1
            heapq.heappush(self.queue, (priority, self.count, threads, claim, future, function, args))
            self.cond.notify_all()
        return future

    def work(self):
        while True:
            with self.cond:
                self.cond.wait_for(lambda: self.stopping or (self.queue and self.free > 0))
                if not self.queue:
                    return
                _, _, threads, claim, future, function, args = heapq.heappop(self.queue)
                # A job never waits for a second slot. Unless it claims them, it takes extra slots
                # only when no queued job could use them, so no slot stands idle while work is queued.
                spare = self.free if claim else self.free - len(self.queue)
                granted = max(1, min(threads or 1, spare))
                self.free -= granted
            try:
                future.set_result(function(*args) if threads is None else function(granted, *args))
            except Exception as error:  # reported with the job's result
                future.set_exception(error)
            with self.cond:
                self.free += granted
                self.cond.notify_all()

    def shutdown(self):
        with self.cond:
            self.stopping = True
            self.cond.notify_all()


# COVERAGE
def check_exclusions(build):
    """Each coverage_off line of dv/tb/coverage.vlt ends with the text of the RTL line it excludes,
    or of the first and last lines of its range, and that text must still be there."""
    vlt = ROOT / "dv" / "tb" / "coverage.vlt"
    log = build / "coverage" / "exclusions.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    rule_form = re.compile(r'coverage_off -file "\*?(rtl/[^"]+)" -lines (\d+)(?:-(\d+))?')
    problems = []
    total = bad = 0

    def flat(text):
        return " ".join(text.split())

    for number, line in enumerate(vlt.read_text().splitlines(), 1) if vlt.exists() else []:
        rule, _, expected = (part.strip() for part in line.partition("//"))
        if not rule or rule == "`verilator_config":
            continue
        total += 1
        match = rule_form.fullmatch(rule)
        name = f"{match.group(1)} {match.group(2)}{'-' + match.group(3) if match.group(3) else ''}" if match else rule
        found = []
        if not match or not expected:
            found.append("not read: a coverage_off line needs -file, -lines and the expected text")
        else:
            path = ROOT / match.group(1)
            lines = [int(match.group(2))] + ([int(match.group(3))] if match.group(3) else [])
            texts = [flat(part) for part in expected.split(" ... ")]
            source = path.read_text(errors="replace").splitlines() if path.exists() else []
            if not source or len(texts) != len(lines):
                found.append("not read: the file is missing, or there is not one text per end of the range")
            for line_number, text in zip(lines, texts) if source else []:
                actual = flat(source[line_number - 1]) if 0 < line_number <= len(source) else "(no such line)"
                if actual == text:
                    continue
                # name the line that now holds the text, when exactly one does
                moved = [i for i, other in enumerate(source, 1) if flat(other) == text]
                hint = f" (the text is now on line {moved[0]})" if len(moved) == 1 else ""
                found.append(f"line {line_number} reads '{actual}', expected '{text}'{hint}")
        bad += bool(found)
        problems += [f"exclusion {name} (coverage.vlt line {number}): {problem}" for problem in found]
    if not total:
        problems.append("no exclusion read from dv/tb/coverage.vlt")
    log.write_text("".join(f"{problem}\n" for problem in problems))
    for problem in problems:
        print(f"coverage {problem}", flush=True)
    print(f"coverage exclusions: {total - bad} of {total} on their lines", flush=True)
    return [("coverage/exclusions", not problems, 0.0, log)]


def coverage_records(path):
    """(type, hierarchy, comment, count) of every record in a Verilator coverage file."""
    for line in path.read_text(errors="replace").splitlines():
        match = re.match(r"^C '(.*)' (\d+)$", line)
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
        yield fields.get("t", ""), fields.get("h", ""), fields.get("o", ""), int(match.group(2))


def point_hits(records, name):
    """Hits of a named cover point, or of each bin below a named covergroup node, summed over
    every bench and instance that has it."""
    parts = name.split(".")
    bins = {}
    for kind, hier, comment, count in records:
        if kind not in ("user", "covergroup"):
            continue
        path = hier.split(".")
        if comment == name:
            bins[()] = bins.get((), 0) + count
            continue
        for i in range(len(path) - len(parts) + 1):
            if path[i:i + len(parts)] == parts:
                below = tuple(path[i + len(parts):])
                bins[below] = bins.get(below, 0) + count
                break
    return list(bins.values())


def coverage_report(build, data_files):
    """Merge the tests' coverage, then check lines and branches of rtl/ and the listed cover points."""
    out = build / "coverage"
    out.mkdir(parents=True, exist_ok=True)
    log = out / "coverage.log"
    merged, info, rtl_info = out / "merged.dat", out / "all.info", out / "rtl.info"
    by_line, by_source = out / "by_line.dat", out / "by_source.dat"
    merge = ["verilator_coverage", "--write", str(merged), *map(str, data_files)]
    steps = [
        # each RTL line and branch counts once, summed over every instance and parameter variant
        ["verilator_coverage", "--write", str(by_source), str(by_line)],
        ["verilator_coverage", "--write-info", str(info), str(by_source)],
        ["verilator_coverage", "--annotate", str(out / "annotated"), "--annotate-min", "1", str(merged)],
        ["lcov", "--branch-coverage", "--extract", str(info), "rtl/*", "-o", str(out / "rtl_chk.info")],
        ["lcov", "--branch-coverage", "--remove", str(out / "rtl_chk.info"), "rtl/chk/*", "-o", str(rtl_info)],
        ["lcov", "--branch-coverage", "--summary", str(rtl_info)],
    ]
    text = summary = ""

    def tool(step):
        nonlocal text, summary
        proc = subprocess.run(step, cwd=ROOT, capture_output=True, text=True)
        summary = proc.stdout + proc.stderr
        text += f"$ {' '.join(step[:3])} ...\n{summary}"
        return proc.returncode == 0

    ok = bool(data_files) and all(shutil.which(step[0]) for step in [merge, *steps]) and tool(merge)
    if ok:
        # drop the instance path and the parameter variant in the page name (tj_collar__A8_M1)
        by_line.write_text("".join(
            re.sub(r"(\x01page\x02[^\x01']*?)__[^\x01']*", r"\1", re.sub(r"\x01h\x02[^\x01']*", "", line)) + "\n"
            for line in merged.read_text(errors="replace").splitlines()))
    for step in steps if ok else []:
        if not tool(step):
            ok = False
            break
    log.write_text(text if ok else text + "\ncoverage merge failed or a tool is missing\n")
    results = []
    for kind in ("lines", "branches"):
        match = re.search(rf"^\s*{kind}\.+: ([\d.]+)% \((\d+) of (\d+)", summary, re.M) if ok else None
        figure = float(match.group(1)) if match else 0.0
        if match:
            print(f"coverage {kind}: {figure:.1f}% ({match.group(2)} of {match.group(3)}), minimum {COVERAGE_MIN:.0f}%")
        results.append((f"coverage/{kind}", bool(match) and figure >= COVERAGE_MIN, 0.0, log))

    # every listed cover point has at least one hit in every bin below it
    points_file = CASES / "cover_points.list"
    names = [entry[0] for entry in read_list(points_file)] if points_file.exists() else []
    records = list(coverage_records(merged)) if ok else []
    missed = []
    for name in names:
        hits = point_hits(records, name)
        if not hits or min(hits) == 0:
            missed.append(f"{name} ({'not found' if not hits else f'{hits.count(0)} of {len(hits)} bins without a hit'})")
    with open(log, "a") as out_log:
        out_log.write(f"cover points: {len(names) - len(missed)} of {len(names)} hit\n")
        out_log.writelines(f"missed: {line}\n" for line in missed)
    print(f"cover points: {len(names) - len(missed)} of {len(names)} hit", flush=True)
    results.append(("coverage/points", ok and bool(names) and not missed, 0.0, log))
    return results


def make_check(target, build, timeout=BUILD_TIMEOUT):
    log = build / f"{target}.log"
    code, secs = run(["make", "--no-print-directory", f"BUILD={build}", target], log, timeout)
    return target, code == 0, secs, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--lint", action="store_true")
    parser.add_argument("--elab", action="store_true")
    parser.add_argument("--tests", action="store_true")
    parser.add_argument("--mutants", action="store_true")
    parser.add_argument("--formal", action="store_true")
    parser.add_argument("--coverage", action="store_true", help="build with coverage and check it after the tests")
    parser.add_argument("--coverage-build", action="store_true", help="build with coverage, no check")
    parser.add_argument("--filter", default="")
    parser.add_argument("--only", default="", help="one test, as bench/test")
    parser.add_argument("--suite", default="", help="run the <config>.<suite>.list lists instead")
    parser.add_argument("--timeout", type=int, default=TEST_TIMEOUT, help="seconds per test")
    parser.add_argument("--build-timeout", type=int, default=BUILD_TIMEOUT, help="seconds per build or make check")
    args = parser.parse_args()
    atexit.register(kill_live_groups)
    signal.signal(signal.SIGTERM, lambda number, frame: sys.exit(128 + number))
    build = (ROOT / args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    known = {entry[0]: " ".join(entry[1:]) for entry in read_list(KNOWN)} if KNOWN.exists() else {}
    results = check_exclusions(build) if args.coverage else []

    # Every job takes one slot per thread. The proofs start first because they run longest on one
    # slot, then the builds, then each finished build's mutants ahead of its tests, because a
    # mutant is a rebuild and a test in one job.
    pool = Scheduler(max(1, args.jobs))
    threads = min(2, args.jobs)
    wide = args.jobs >= LONG_POLE_MIN_SLOTS
    checks = []
    if args.lint:
        checks += ["lint-min", "lint-full", "lint-cluster", "lint-collar", "lint-pipe"]
    if args.elab:
        checks += ["elab-min", "elab-full", "elab-cluster", "elab-collar"]
    if args.formal:
        checks += ["formal"]
    if args.tests and not args.suite and not args.only and re.search(args.filter, "fourstate"):
        checks += ["test-4state"]
    check_jobs = [pool.submit(PRIORITY_FIRST if target == "formal" else PRIORITY_TEST, make_check, target, build, args.build_timeout)
                  for target in checks]

    selected = []
    if args.tests:
        selected = [b for b in benches(args.suite) if re.search(args.filter, b[0])]
        # top-level benches first, because they take longest to build, then by number of tests
        selected.sort(key=lambda bench: (bench[0].startswith("unit_"), -len(bench[4])))
        if args.only:
            bench, test = args.only.split("/", 1)
            selected = [(*b[:4], [t for t in b[4] if t[0] == test]) for b in selected if b[0] == bench]
    test_jobs = {}
    lock = threading.Lock()

    # Each row waits for its bench's own build, so the compiler cache holds every object that
    # the mutant leaves unchanged.
    rows = {}
    mutant_jobs = {}
    order = []
    waived = {}
    proved = {}
    if args.mutants:
        spec = importlib.util.spec_from_file_location("mutants", ROOT / "dv" / "mutants" / "run.py")
        mutants = importlib.util.module_from_spec(spec)
        spec.loader.exec_module(mutants)
        spec = importlib.util.spec_from_file_location("proofs", ROOT / "dv" / "mutants" / "prove.py")
        proofs = importlib.util.module_from_spec(spec)
        spec.loader.exec_module(proofs)
        waived_file = ROOT / "dv" / "mutants" / "waived.list"
        waived = {entry[0]: " ".join(entry[1:]) for entry in read_list(waived_file)} if waived_file.exists() else {}
        proved = proofs.load_list()
        for row in mutants.load_rows():
            rows.setdefault(row["test"].split("/", 1)[0], []).append(row)
            order.append(row["id"])

    # a row settled by proof runs its test, then the proof
    def queue_mutants(bench):
        for row in rows.pop(bench, []):
            if row["id"] in proved:
                mutant_jobs[row["id"]] = pool.submit(PRIORITY_MUTANT, proofs.run_proved_row, row, build / "mutants",
                                                     proved[row["id"]][0], args.coverage, threads=threads)
            else:
                mutant_jobs[row["id"]] = pool.submit(PRIORITY_MUTANT, mutants.run_row, row, build / "mutants",
                                                     args.coverage, threads=threads)

    # A build queues its bench's tests and mutants before it returns, so they are known once it is done.
    def build_and_queue(granted, name, files, top, extra, tests):
        covered = (args.coverage or args.coverage_build) and name not in UNCOVERED
        bench, ok, secs = compile_bench(build, name, files, top, extra, granted, covered, args.build_timeout)
        print(f"compile {name}: {'ok' if ok else 'FAILED'} ({secs:.0f} s)", flush=True)
        with lock:
            queue_mutants(name)
            for test in tests:
                if ok:
                    priority = PRIORITY_LONG_TEST if name in LONG_POLE else PRIORITY_TEST
                    test_jobs[(name, test[0])] = pool.submit(priority, run_test, build, name, test, args.timeout,
                                                              covered)
                else:
                    test_jobs[(name, test[0])] = done_future((f"{name}/{test[0]}", False, 0.0,
                                                              build / name / "compile.log"))
        return bench, ok, secs

    compile_jobs = []
    for name, files, top, extra, tests in selected:
        if wide and name in LONG_POLE:
            job = pool.submit(PRIORITY_FIRST, build_and_queue, name, files, top, extra, tests,
                              threads=args.jobs // 2, claim=True)
        else:
            job = pool.submit(PRIORITY_BUILD, build_and_queue, name, files, top, extra, tests, threads=threads)
        compile_jobs.append(job)
    # rows whose bench this run does not build
    for bench in [bench for bench in rows if bench not in {name for name, *_ in selected}]:
        queue_mutants(bench)
    # the workers start once the first jobs are queued, so the priorities hold from the first pick
    pool.start()

    for job in compile_jobs:
        job.result()
    for job in check_jobs:
        target, ok, secs, log = job.result()
        tasks = []
        if target == "formal":
            text = log.read_text(errors="replace") if log.exists() else ""
            tasks = re.findall(r"^formal (\S+): (.+) in (\d+) s$", text, re.M)
        # one result per proof task, from the lines make formal prints; the target's own result
        # stands only if it printed none or failed with every task passing
        results += [(f"formal/{name}", status == "PASS", float(took), log) for name, status, took in tasks]
        if not tasks or (not ok and all(status == "PASS" for _, status, _ in tasks)):
            results.append((target, ok, secs, log))
    for name, _, _, _, tests in selected:
        for test in tests:
            results.append(test_jobs[(name, test[0])].result())
    if args.coverage:
        data = [build / name / f"{test[0]}.cov.dat" for name, _, _, _, tests in selected for test in tests]
        results += coverage_report(build, [path for path in data if path.exists()])
    outcomes = collections.Counter()
    for ident in order:
        row, outcome = mutant_jobs[ident].result()
        log = build / "mutants" / row["id"] / "run.log"
        ok = outcome in ("killed", "proved") or (outcome == "survived" and row["id"] in waived)
        note = f" (waived: {waived[row['id']]})" if row["id"] in waived else ""
        if row["id"] in proved:
            note = f" (by {proved[row['id']][0]}: {proved[row['id']][1]})"
            proof_log = build / "mutants" / f"{row['id']}_proof" / "proof.log"
            log = proof_log if proof_log.exists() else log
        print(f"mutant {row['id']} ({row['unit']}, {row['test']}): {outcome}{note}", flush=True)
        results.append((f"mutant/{row['id']}", ok, 0.0, log))
        outcomes[outcome + (" and waived" if outcome == "survived" and row["id"] in waived else "")] += 1
    if order:
        counts = ", ".join(f"{number} {outcome}" for outcome, number in sorted(outcomes.items()))
        print(f"mutants: {len(order)} rows, {counts}", flush=True)
    pool.shutdown()

    # SUMMARY
    passed = failed = unexpected = 0
    for name, ok, secs, log in results:
        if ok:
            passed += 1
            state = "PASS"
            if name in known:
                unexpected += 1
                state = "PASS (listed as a known failure: remove it from the list)"
        else:
            failed += 1
            state = f"FAIL (known: {known[name]})" if name in known else "FAIL"
            if name not in known:
                unexpected += 1
        print(f"{state:6} {name} ({secs:.0f} s) {os.path.relpath(log, ROOT) if not ok else ''}".rstrip())
    if unexpected:
        print(f"{unexpected} result(s) differ from the known-failure list")
    print(f"{passed} passed, {failed} failed")
    return 1 if unexpected or not results else 0


if __name__ == "__main__":
    sys.exit(main())
