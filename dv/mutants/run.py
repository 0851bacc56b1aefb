"""Apply one mutant of the table to a copy of the source and run the test that should catch it."""

import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = Path(__file__).resolve().parent / "mutants.tsv"


def apply(row, work):
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for item in ("rtl", "dv", "Makefile"):
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, work / item, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy(source, work / item)
    path = work / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = locate(row, [line.strip() for line in lines])
    if number is None:
        return False
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def previous_code(lines, number):
    for index in range(number - 1, -1, -1):
        if lines[index]:
            return lines[index]
    return ""


def drawn_lines(row):
    """The row's file as it was when the row was drawn, stripped, or None."""
    drawn = subprocess.run(["git", "log", "-n", "1", "--format=%H", "-S", row["id"] + "\t", "--",
                            str(TABLE.relative_to(ROOT))], cwd=ROOT, capture_output=True, text=True).stdout.strip()
    if not drawn:
        return None
    old = subprocess.run(["git", "show", f"{drawn}:{row['file']}"], cwd=ROOT, capture_output=True, text=True)
    if old.returncode != 0:
        return None
    return [line.strip() for line in old.stdout.splitlines()]


def locate(row, lines):
    """Index of the row's line: at its drawn number, moved with the same line of code above it,
    the one line with its text, or the same occurrence of its text."""
    number = int(row["line"]) - 1
    if number < len(lines) and lines[number] == row["old"]:
        return number
    same = [index for index, text in enumerate(lines) if text == row["old"]]
    old_lines = drawn_lines(row)
    drawn_here = old_lines is not None and number < len(old_lines) and old_lines[number] == row["old"]
    if drawn_here:
        above = previous_code(old_lines, number)
        matches = [index for index in same if previous_code(lines, index) == above]
        if len(matches) == 1:
            return matches[0]
    if len(same) == 1:
        return same[0]
    if not drawn_here:
        return None
    # the same occurrence of the text, when the file still has as many
    old_same = [index for index, text in enumerate(old_lines) if text == row["old"]]
    return same[old_same.index(number)] if len(same) == len(old_same) else None


def run_row(jobs, row, build, coverage=False):
    """Killed only by a failing test: a build error or a wall-clock time-out is no kill."""
    work = build / row["id"]
    start = time.time()
    if not apply(row, work):
        return row, "line gone"
    copied = time.time()
    # the same build flags as the run that called us, so the compiler cache serves unchanged modules
    proc = subprocess.run([sys.executable, "dv/run.py", "--build", "build", "--jobs", str(jobs), "--tests",
                           "--only", row["test"], *(["--coverage-build"] if coverage else [])], cwd=work,
                          capture_output=True, text=True)
    # the cost of each row, for the CI time budget
    took = f"copy {copied - start:.0f} s, build and test {time.time() - copied:.0f} s\n"
    (work / "run.log").write_text(proc.stdout + proc.stderr + took)
    bench, test = row["test"].split("/", 1)
    outcome = outcome_of(proc.stdout, work / "build" / bench, bench, test)
    tidy(work, row["file"])
    return row, outcome


def outcome_of(stdout, bench_dir, bench, test):
    if "compile " + bench + ": FAILED" in stdout:
        return "does not build"
    log = bench_dir / f"{test}.log"
    if not log.exists():
        return "not run"
    if "TIMEOUT after" in log.read_text(errors="replace"):
        return "timed out"
    killed = any(line.startswith("FAIL") for line in stdout.splitlines())
    return "killed" if killed else "survived"


def tidy(work, mutated):
    """Keep the logs and the mutated file of a row, and drop its source copy and build."""
    keep = work / "kept"
    keep.mkdir(exist_ok=True)
    if (work / mutated).exists():
        shutil.copy(work / mutated, keep / Path(mutated).name)
    for log in (work / "build").rglob("*.log"):
        target = keep / "_".join(log.relative_to(work / "build").parts)
        shutil.copy(log, target)
    for item in ("rtl", "dv", "Makefile", "build"):
        path = work / item
        if path.is_dir():
            shutil.rmtree(path)
        elif path.exists():
            path.unlink()


def load_rows():
    header, *body = TABLE.read_text().splitlines()
    names = header.split("\t")
    return [dict(zip(names, line.split("\t"))) for line in body if line.strip()]
