#!/usr/bin/env python3
"""Verilator benches per test area."""

import argparse
import glob
import os
import resource
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))

from run_tests import config_name, read_lists  # noqa: E402

# Test files each area's bench compiles. The adaptive tests call control helpers and the
# navigation tests call transmit helpers. Every other area's file is shadowed by an empty
# dispatcher in dv/vl/skip, found first because its -I comes ahead of the bench's +incdir.
AREAS = {
    "rx": ["rx"],
    "ctl": ["ctl"],
    "adapt": ["ctl", "adapt"],
    "tx": ["tx"],
    "nav": ["tx", "nav"],
}
ALL_AREAS = ["rx", "ctl", "adapt", "tx", "nav"]
SOURCE_DIRS = ["rtl", "dv/tb", "dv/sva", "dv/macros", "dv/vl/skip"]
SOURCE_FILES = ["dv/sim.f", "dv/tb.f", "dv/sva.f", "dv/vl/coverage.vlt"]

FLAGS = [
    "--binary", "--timing", "--assert",
    "--coverage-line", "--coverage-user",
    "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-TICKCOUNT",
    "--output-split-cfuncs", "2000",
    "--top-module", "tb_lsbf", "-o", "Vtb",
]


def newest_source():
    newest = 0.0
    paths = [os.path.join(ROOT, path) for path in SOURCE_FILES]
    for folder in SOURCE_DIRS:
        paths += glob.glob(os.path.join(ROOT, folder, "**", "*.*"), recursive=True)
    for path in paths:
        if os.path.isfile(path):
            newest = max(newest, os.path.getmtime(path))
    return newest


def command_of(area, overrides, folder, args):
    command = ["verilator"] + FLAGS + ["--Mdir", folder, "--build-jobs", str(args.jobs),
                                       "-j", str(args.jobs),
                                       "-MAKEFLAGS", f"OPT_FAST={args.opt} OPT_SLOW=-O0 OPT_GLOBAL={args.opt}"]
    for other in ALL_AREAS:
        if other not in AREAS[area]:
            command.append(f"-Idv/vl/skip/{other}")
    for item in overrides:
        command.append(f"-G{item}")
    return command + ["dv/vl/coverage.vlt", "-f", "dv/sim.f", "-f", "dv/tb.f"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/vl")
    parser.add_argument("--jobs", type=int, default=4)
    # Compile unoptimized, because gcc spends most of the build on the design's large
    # evaluation functions and the test runs are short
    parser.add_argument("--opt", default="-O0")
    parser.add_argument("--lists", default=os.path.join(ROOT, "dv/tests/*.list"))
    parser.add_argument("--area", action="append", help="build only these areas")
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)

    # Collect the builds the lists need
    builds = []
    for test in read_lists(args.lists):
        area = os.path.splitext(test["list"])[0]
        if area not in AREAS:
            raise SystemExit(f"verilate: no build rule for the tests of {test['list']}")
        key = (area, tuple(test["overrides"]))
        if key not in builds and (not args.area or area in args.area):
            builds.append(key)
    print(f"verilate: {len(builds)} builds in {args.build}", flush=True)

    newest = newest_source()
    failed = []
    os.makedirs(args.build, exist_ok=True)
    for number, (area, overrides) in enumerate(builds, 1):
        name = f"{area}/{config_name(list(overrides))}"
        folder = os.path.join(args.build, area, config_name(list(overrides)))
        binary = os.path.join(folder, "Vtb")
        if os.path.isfile(binary) and os.path.getmtime(binary) > newest:
            print(f"verilate: [{number}/{len(builds)}] {name} up to date", flush=True)
            continue

        # Verilate and compile, keeping the log beside the build
        print(f"verilate: [{number}/{len(builds)}] {name} building", flush=True)
        os.makedirs(folder, exist_ok=True)
        if os.path.isfile(binary):
            os.remove(binary)
        start = time.time()
        cpu_start = resource.getrusage(resource.RUSAGE_CHILDREN)
        with open(os.path.join(folder, "build.log"), "w") as log:
            result = subprocess.run(command_of(area, overrides, folder, args), cwd=ROOT,
                                    stdout=log, stderr=subprocess.STDOUT)
        seconds = time.time() - start
        cpu_end = resource.getrusage(resource.RUSAGE_CHILDREN)
        cpu = (cpu_end.ru_utime - cpu_start.ru_utime) + (cpu_end.ru_stime - cpu_start.ru_stime)
        state = "built" if result.returncode == 0 and os.path.isfile(binary) else "FAILED"
        if state == "FAILED":
            failed.append(name)
        print(f"verilate: [{number}/{len(builds)}] {name} {state} in {seconds:.0f} s, "
              f"{cpu:.0f} s of CPU", flush=True)
        with open(os.path.join(args.build, "build_times.txt"), "a") as times:
            times.write(f"{name} {state} {seconds:.0f} {cpu:.0f}\n")

    for name in failed:
        print(f"verilate: failed {name}, see its build.log")
    print(f"verilate: {len(builds) - len(failed)} built, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
