"""Prove a mutant of the table equivalent to the source, from the row's own eqy configuration."""

import argparse
import importlib.util
import os
import shutil
import signal
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
LIST = HERE / "proved.list"
PROOF_TIMEOUT = 1800

spec = importlib.util.spec_from_file_location("mutant_table", HERE / "run.py")
table = importlib.util.module_from_spec(spec)
spec.loader.exec_module(table)


def prove(row, tool, build, jobs):
    """Proved only on the tool's own pass, never on a failed, undecided or timed-out run."""
    work = build / f"{row['id']}_proof"
    if tool != "eqy" or shutil.which("eqy") is None:
        return "no proof tool"
    if not table.apply(row, work):
        return "line gone"
    shutil.copytree(ROOT / "rtl", work / "gold" / "rtl")
    # the flat-port shells of syn/ serve as proof tops for units with interface ports
    shutil.copytree(ROOT / "syn", work / "syn")
    # eqy runs its partitions through make and sby, so a time-out ends the whole process group
    with open(work / "proof.log", "w") as out:
        proc = subprocess.Popen(["eqy", "-f", "-j", str(jobs), "-d", "eqy", str(HERE / f"{row['id']}.eqy")],
                                cwd=work, stdout=out, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = proc.wait(timeout=PROOF_TIMEOUT)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            out.write(f"\nTIMEOUT after {PROOF_TIMEOUT} s\n")
            return "proof timed out"
    if code == 0 and (work / "eqy" / "PASS").exists():
        return "proved"
    return "not proved" if (work / "eqy" / "FAIL").exists() else "proof undecided"


def run_proved_row(jobs, row, build, tool, coverage=False):
    """The row's test still runs, and must not catch what the proof calls equivalent."""
    row, outcome = table.run_row(jobs, row, build, coverage)
    if outcome not in ("survived", "killed"):
        return row, outcome
    proof = prove(row, tool, build, jobs)
    if proof == "proved" and outcome == "killed":
        return row, "killed but proved"
    return row, proof


def load_list():
    entries = {}
    for line in LIST.read_text().splitlines():
        line = line.split("#", 1)[0].split()
        if line:
            entries[line[0]] = (line[1], " ".join(line[2:]))
    return entries


if __name__ == "__main__":
    parser = argparse.ArgumentParser()
    parser.add_argument("rows", nargs="*", help="default: every row of proved.list")
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    rows = {row["id"]: row for row in table.load_rows()}
    listed = load_list()
    failed = 0
    for ident in args.rows or listed:
        tool = listed[ident][0] if ident in listed else "eqy"
        outcome = prove(rows[ident], tool, (ROOT / args.build).resolve() / "mutants", args.jobs)
        print(f"mutant {ident}: {outcome}")
        failed += outcome != "proved"
    sys.exit(1 if failed else 0)
