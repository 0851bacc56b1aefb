#!/usr/bin/env python3
"""tj_top in Icarus from unknown initial values: boot loads with the marker checked on every link, and the
reset contents of the type table."""

import argparse
import os
import re
import shutil
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run  # noqa: E402

# Icarus refuses the RTL itself (tj_pkg named assignment patterns, interface ports), so Yosys
# elaborates tj_top through slang, which keeps the language's four-state rules, and writes a
# generic netlist that keeps every unknown value.
PARAMS = ["N_CLUSTERS=2", "N_MEMS=4", "HAS_TAP=1", "HAS_FUSE=1", "HAS_DIAG=1"]
TESTS = {
    "boot_blank": ["+image=blank"],
    "boot_passes": ["+image=passes"],
    "reset_types": ["+image=blank", "+test=reset_types"],
}
BENCH = ["dv/model/fakeram7_256x32.sv", "dv/fourstate/tb_link_responder.sv", "dv/fourstate/tb_fourstate.sv"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    args = parser.parse_args()
    folder = (ROOT / args.build).resolve() / "fourstate"
    folder.mkdir(parents=True, exist_ok=True)
    missing = [tool for tool in ("yosys", "iverilog", "vvp") if not shutil.which(tool)]
    if missing:
        print(f"fourstate: missing tool {' '.join(missing)}")
        return 1

    netlist = folder / "tj_top.v"
    script = (f"read_slang --top tj_top {' '.join('-G ' + p for p in PARAMS)} -f rtl/tj_full.f "
              f"dv/model/fakeram7_256x32.sv --blackboxed-module fakeram7_256x32; hierarchy -top tj_top; "
              f"proc; bwmuxmap; opt_clean; write_verilog -noattr {netlist}")
    code, secs = run.run(["yosys", "-q", "-p", script], folder / "netlist.log", run.BUILD_TIMEOUT)
    print(f"netlist tj_top: {'ok' if code == 0 else 'FAILED'} ({secs:.0f} s)", flush=True)
    if code != 0:
        return 1
    sim = folder / "sim.vvp"
    code, secs = run.run(["iverilog", "-g2012", "-o", str(sim), "-s", "tb_fourstate", str(netlist), *BENCH],
                         folder / "compile.log", run.BUILD_TIMEOUT)
    print(f"compile tb_fourstate: {'ok' if code == 0 else 'FAILED'} ({secs:.0f} s)", flush=True)
    if code != 0:
        return 1

    failed = 0
    for name, plusargs in TESTS.items():
        log = folder / f"{name}.log"
        code, secs = run.run(["vvp", "-n", str(sim), *plusargs], log, run.TEST_TIMEOUT)
        text = log.read_text(errors="replace")
        passed = code == 0 and re.search(r"^TEST PASSED", text, re.M) and not re.search(r"^(TEST FAILED|ERROR)", text, re.M)
        failed += not passed
        print(f"{'PASS' if passed else 'FAIL'} fourstate/{name} ({secs:.0f} s) "
              f"{'' if passed else os.path.relpath(log, ROOT)}".rstrip(), flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
