#!/usr/bin/env python3
"""Synthesize tj_top and tj_cluster of the small configuration and run the netlist checks on them."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run  # noqa: E402

CONFIG = "small_full"
TEST = "one_cluster_s4"
BLOCKS = {"tj_top": "rtl/tj_full.f", "tj_cluster": "rtl/tj_min.f"}
# RTL and behavioral sources of the netlist bench besides dv/tb/bench.f
RTL_KEPT = ["rtl/tj_pkg.sv", "rtl/tj_link_pipe.sv", "dv/model/fakeram7_256x32.sv"]


def fail(text):
    print(f"netlist: {text}", flush=True)
    sys.exit(1)


def cell_models():
    if "FLOW_HOME" not in os.environ:
        fail("FLOW_HOME is not set")
    folder = Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(folder.glob("*RVT*.v")) + [folder / "empty.v"]
    if not all(path.exists() for path in models) or len(models) < 2:
        fail(f"ASAP7 cell models missing in {folder}")
    return [str(path) for path in models]


def config_defines():
    return [arg for arg in (ROOT / "dv" / "tb" / "configs" / f"{CONFIG}.args").read_text().split()
            if arg.startswith("+define+")]


def netlists(build, suffix=""):
    paths = [build / "netlist" / f"{block}{suffix}.v" for block in BLOCKS]
    missing = [str(path) for path in paths if not path.exists()]
    if missing:
        fail(f"no netlist {' '.join(missing)} (make netlist-synth)")
    return [str(path) for path in paths]


# PARAMETERS
# The bench configuration is printed by a small Verilator program, so the netlists take exactly
# the parameters the RTL bench gives tj_top and tj_cluster.
def parameters(build):
    folder = build / "netlist" / "params"
    folder.mkdir(parents=True, exist_ok=True)
    cmd = ["verilator", "--binary", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Mdir", str(folder), "-o", "params",
           "--top-module", "tb_params", *config_defines(), "rtl/tj_pkg.sv", "+incdir+dv/model",
           "dv/model/tj_dv_pkg.sv", "dv/tb/tb_cfg_pkg.sv", "dv/netlist/tb_params.sv"]
    code, _ = run.run(cmd, folder / "build.log", run.BUILD_TIMEOUT)
    if code != 0:
        fail(f"parameter program did not build, see {folder / 'build.log'}")
    text = subprocess.run([str(folder / "params")], capture_output=True, text=True).stdout
    values = dict(re.findall(r"^(\w+) (.+)$", text, re.M))
    if set(values) != {"top", "cluster", "ports"}:
        fail(f"parameter program printed {text!r}")
    return values


# SYNTHESIS
def synth(build):
    values = parameters(build)
    params = {"tj_top": values["top"], "tj_cluster": values["cluster"]}

    def one(block):
        work = build / "netlist" / block
        code, secs = run.run(["bash", "syn/block/run.sh", block, BLOCKS[block], params[block], str(work)],
                             build / "netlist" / f"{block}.log", run.BUILD_TIMEOUT,
                             env={**os.environ, "NUM_CORES": "1", "TMPDIR": "/tmp"})
        netlist = work / "results" / "asap7" / block / "base" / "1_2_yosys.v"
        print(f"synth {block}: {'ok' if code == 0 and netlist.exists() else 'FAILED'} ({secs:.0f} s)", flush=True)
        return block, code == 0 and netlist.exists(), netlist

    with concurrent.futures.ThreadPoolExecutor(2) as pool:
        results = list(pool.map(one, BLOCKS))
    for block, ok, netlist in results:
        if not ok:
            fail(f"synthesis of {block} failed, see {build / 'netlist' / (block + '.log')}")
        (build / "netlist" / f"{block}.v").write_text(netlist.read_text())
    with concurrent.futures.ThreadPoolExecutor(2) as pool:
        results = list(pool.map(lambda block: flatten(build, block), BLOCKS))
    if not all(results):
        fail("flattening a netlist failed, see the flat logs in " + str(build / "netlist"))
    (build / "netlist" / "ports.txt").write_text(values["ports"] + "\n")


# Verilator 5.052 slows down much faster than the cell count grows, and tj_cluster alone on the
# cell models had not verilated after 15 minutes. For the Verilator run Yosys replaces every cell by
# its Liberty function and flattens the cells into their modules. Icarus keeps the cell models.
def flatten(build, block):
    folder = Path(os.environ.get("FLOW_HOME", "")) / "platforms" / "asap7" / "lib" / "NLDM"
    libraries = sorted(folder.glob("asap7sc7p5t_*_RVT_TT_nldm_2*.lib*"))
    if len(libraries) != 5:
        print(f"netlist: expected five ASAP7 RVT TT Liberty files in {folder}, found {len(libraries)}")
        return False
    script = "".join(f"read_liberty -ignore_miss_func -overwrite {path}; " for path in libraries)
    script += (f"read_verilog {build / 'netlist' / block}.v; hierarchy -top {block}; flatten; "
               f"hierarchy -top {block}; opt_clean -purge; write_verilog -noattr {build / 'netlist' / block}_flat.v")
    code, secs = run.run(["yosys", "-q", "-p", script], build / "netlist" / f"{block}_flat.log", run.BUILD_TIMEOUT)
    print(f"flatten {block}: {'ok' if code == 0 else 'FAILED'} ({secs:.0f} s)", flush=True)
    return code == 0


# TOP-LEVEL TEST
# The bench swaps in the netlists under TB_NETLIST and leaves out the bound checkers and cover
# points, which name RTL internals.
def test(build, jobs):
    bench = "netlist_" + CONFIG
    folder = build / bench
    folder.mkdir(parents=True, exist_ok=True)
    cmd = ["verilator", *run.VERILATOR_FLAGS, "-j", str(jobs), "--build-jobs", str(jobs), "-Mdir", str(folder),
           "-o", "sim", "--top-module", "tb_top", *config_defines(), "+define+TB_NETLIST", *RTL_KEPT,
           *netlists(build, "_flat"), "-f", "dv/tb/bench.f"]
    env = {**os.environ, "OBJCACHE": "ccache"} if shutil.which("ccache") else None
    code, secs = run.run(cmd, folder / "compile.log", run.BUILD_TIMEOUT, env=env)
    print(f"compile {bench}: {'ok' if code == 0 else 'FAILED'} ({secs:.0f} s)", flush=True)
    if code != 0 or not (folder / "sim").exists():
        fail(f"netlist bench did not build, see {folder / 'compile.log'}")
    entry = [line for line in run.read_list(run.CASES / f"{CONFIG}.list") if line[0] == TEST]
    if len(entry) != 1:
        fail(f"{TEST} is not in {CONFIG}.list")
    name, passed, secs, log = run.run_test(build, bench, entry[0], timeout=3600)
    print(f"{'PASS' if passed else 'FAIL'} {name} ({secs:.0f} s) {os.path.relpath(log, ROOT) if not passed else ''}")
    return passed


# RESET FROM X
def reset_x(build):
    folder = build / "netlist" / "reset_x"
    folder.mkdir(parents=True, exist_ok=True)
    ports = (build / "netlist" / "ports.txt").read_text().split()
    overrides = [f"-Ptb_reset_x.{key}={value}" for key, value in zip(ports[::2], ports[1::2])]
    cmd = ["iverilog", "-g2012", "-gno-specify", "-o", str(folder / "sim.vvp"), "-s", "tb_reset_x", *overrides,
           "dv/model/fakeram7_256x32.sv", *cell_models(), *netlists(build), "dv/netlist/tb_reset_x.sv"]
    code, secs = run.run(cmd, folder / "compile.log", run.BUILD_TIMEOUT)
    print(f"compile reset_x: {'ok' if code == 0 else 'FAILED'} ({secs:.0f} s)", flush=True)
    if code != 0:
        fail(f"Icarus build failed, see {folder / 'compile.log'}")
    code, secs = run.run(["vvp", "-n", str(folder / "sim.vvp")], folder / "run.log", run.TEST_TIMEOUT)
    text = (folder / "run.log").read_text(errors="replace")
    print("".join(line + "\n" for line in text.splitlines() if re.match(r"^(X|1) |^\d+ cycles", line)), end="")
    passed = code == 0 and re.search(r"^NETLIST X CHECK PASSED", text, re.M) is not None
    print(f"{'PASS' if passed else 'FAIL'} reset_x ({secs:.0f} s) {os.path.relpath(folder / 'run.log', ROOT)}")
    return passed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("step", choices=["synth", "test", "x"])
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    os.chdir(ROOT)
    build = (ROOT / args.build).resolve()
    if args.step == "synth":
        synth(build)
        return 0
    return 0 if (test(build, args.jobs) if args.step == "test" else reset_x(build)) else 1


if __name__ == "__main__":
    sys.exit(main())
