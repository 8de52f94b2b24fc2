#!/usr/bin/env python3
"""Verilator benches per parameter set."""

import argparse
import glob
import os
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))

from run_tests import config_name, read_lists  # noqa: E402

# Every bench holds the tests of every area. The runner looks a bench up by area and
# parameter set, so each area's folder links to the shared bench.
SOURCE_DIRS = ["rtl", "dv/tb", "dv/sva", "dv/macros", "dv/cov", "dv/ho", "dv/trk", "dv/gen", "dv/solver"]
SOURCE_FILES = ["dv/sim.f", "dv/tb.f", "dv/sva.f", "dv/vl/coverage.vlt"]
SHARED = "all"

# Wait for this much free memory before a build starts, more at N_ELEM 32, whose Verilator step
# alone reached 5.2 GB
MEMORY_NEEDED_KB = 3 * 1024 * 1024
MEMORY_NEEDED_LARGE_KB = 6 * 1024 * 1024

# Keep output groups off, so that every generated file compiles on its own. Verilator otherwise
# joins them into one group per compile job, and at N_ELEM 32 a single group's compile grew past
# 6 GB. large_files.mk can then compile the largest files without optimization.
# The C++ is compiled by a make of its own after Verilator ends, because Verilator stays resident
# through a compile that it starts itself, and at N_ELEM 32 the kernel killed it there, holding
# 5.2 GB, on the shared machine.
FLAGS = [
    "--main", "--exe", "--timing", "--assert",
    "--coverage-line", "--coverage-user",
    "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-TICKCOUNT",
    "--output-split", "20000", "--output-split-cfuncs", "2000", "--output-groups", "0",
    "-o", "Vtb",
]

# Cover points of the whole block, bound only into the Verilator benches
COVER_FILES = ["dv/cov/lsbf_cover.sv", "dv/cov/lsbf_cover_handover.sv", "dv/cov/lsbf_cover_solver.sv"]
TOP_FILES = ["-f", "dv/sim.f", "-f", "dv/tb.f"] + COVER_FILES


def top_spec(overrides):
    """Build of the top-level testbench at one parameter set."""
    spec = {"name": config_name(list(overrides)), "top": "tb_lsbf", "files": TOP_FILES,
            "params": list(overrides)}
    # Turn the dataflow optimization off at N_ELEM 32. It merges the coefficient bank's read
    # multiplexer into one 20 MB function that no output split divides, whose compile took 14
    # minutes and 6.8 GB.
    if any(item.startswith("N_ELEM=") and int(item.split("=")[1]) >= 32 for item in overrides):
        spec["options"] = ["-fno-dfg"]
        spec["memory_kb"] = MEMORY_NEEDED_LARGE_KB
    return spec


def newest_source():
    newest = 0.0
    paths = [os.path.join(ROOT, path) for path in SOURCE_FILES]
    for folder in SOURCE_DIRS:
        paths += glob.glob(os.path.join(ROOT, folder, "**", "*.*"), recursive=True)
    for path in paths:
        if os.path.isfile(path):
            newest = max(newest, os.path.getmtime(path))
    return newest


def list_paths(path):
    """Source files and include folders that a file list names, through nested lists."""
    paths = []
    with open(os.path.join(ROOT, path)) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("-f "):
                paths += list_paths(line[3:].strip())
            elif line.startswith("+incdir+"):
                paths += glob.glob(os.path.join(ROOT, line[len("+incdir+"):], "**", "*.*h"), recursive=True)
            elif line:
                paths.append(os.path.join(ROOT, line))
    return paths + [os.path.join(ROOT, path)]


def newest_of(spec):
    """Time of the newest source a build reads."""
    paths = [os.path.join(ROOT, "dv/vl/coverage.vlt")]
    files = list(spec["files"])
    while files:
        item = files.pop(0)
        if item == "-f":
            paths += list_paths(files.pop(0))
        else:
            paths.append(os.path.join(ROOT, item))
    return max(os.path.getmtime(path) for path in paths if os.path.isfile(path))


def memory_available_kb():
    with open("/proc/meminfo") as handle:
        for line in handle:
            if line.startswith("MemAvailable:"):
                return int(line.split()[1])
    return 0


def command_of(spec, folder, jobs, opt):
    command = ["verilator"] + FLAGS + ["--top-module", spec["top"], "--Mdir", folder, "-j", str(jobs)]
    for item in spec["params"]:
        command.append(f"-G{item}")
    return command + spec.get("options", []) + ["dv/vl/coverage.vlt"] + spec["files"]


def compile_command(spec, folder, jobs, opt):
    return ["make", "-C", folder, "-f", f"V{spec['top']}.mk", "-j", str(jobs),
            f"OPT_FAST={opt}", "OPT_SLOW=-O0", f"OPT_GLOBAL={opt}",
            "-f", os.path.join(ROOT, "dv/vl/large_files.mk")]


def run_step(command, log):
    """Exit code, wall seconds and resource use of one build step."""
    start = time.time()
    process = subprocess.Popen(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
    _, status, usage = os.wait4(process.pid, 0)
    return os.waitstatus_to_exitcode(status), time.time() - start, usage


def parameter_sets(lists):
    """Parameter sets of the lists, largest last, with the areas that use each."""
    found = {}
    for test in read_lists(lists):
        area = os.path.splitext(test["list"])[0]
        found.setdefault(tuple(test["overrides"]), set()).add(area)

    def size(overrides):
        values = {"N_ELEM": 16, "N_BEAM": 4, "N_TAP": 3}
        for item in overrides:
            name, value = item.split("=")
            if name in values:
                values[name] = int(value)
        return values["N_ELEM"] * values["N_BEAM"] * values["N_TAP"]

    # Build the default first, because most tests use it
    return sorted(found.items(), key=lambda item: (item[0] != (), size(item[0])))


def link_areas(build, overrides, areas):
    name = config_name(list(overrides))
    for area in areas:
        os.makedirs(os.path.join(build, area), exist_ok=True)
        link = os.path.join(build, area, name)
        if os.path.islink(link) or os.path.exists(link):
            if os.path.realpath(link) == os.path.realpath(os.path.join(build, SHARED, name)):
                continue
            os.remove(link)
        os.symlink(os.path.join("..", SHARED, name), link)


def build_one(number, count, spec, args, newest, lock, failed, folder=None):
    name = spec["name"]
    folder = folder or os.path.join(args.build, SHARED, name)
    binary = os.path.join(folder, "Vtb")
    newest = newest_of(spec)
    if os.path.isfile(binary) and os.path.getmtime(binary) > newest:
        print(f"verilate: [{number}/{count}] {name} up to date", flush=True)
        return

    # Start only with enough memory left for the C++ compile
    while memory_available_kb() < spec.get("memory_kb", MEMORY_NEEDED_KB):
        print(f"verilate: [{number}/{count}] {name} waiting for memory", flush=True)
        time.sleep(30)

    # Verilate, then compile, keeping the log beside the build
    print(f"verilate: [{number}/{count}] {name} building", flush=True)
    os.makedirs(folder, exist_ok=True)
    if os.path.isfile(binary):
        os.remove(binary)
    jobs = max(1, args.jobs // args.parallel)
    steps = []
    with open(os.path.join(folder, "build.log"), "w") as log:
        steps.append(run_step(command_of(spec, folder, jobs, args.opt), log))
        if steps[0][0] == 0:
            log.flush()
            steps.append(run_step(compile_command(spec, folder, jobs, args.opt), log))
    seconds = sum(step[1] for step in steps)
    cpu = sum(step[2].ru_utime + step[2].ru_stime for step in steps)
    peaks = [step[2].ru_maxrss // 1024 for step in steps]
    state = "built" if all(step[0] == 0 for step in steps) and os.path.isfile(binary) else "FAILED"
    split = ", ".join(f"{label} {step[1]:.0f} s, {peak} MB"
                      for label, step, peak in zip(("verilate", "compile"), steps, peaks))
    with lock:
        if state == "FAILED":
            failed.append(name)
        print(f"verilate: [{number}/{count}] {name} {state} in {seconds:.0f} s ({split}), "
              f"{cpu:.0f} s of CPU, {max(peaks)} MB at most", flush=True)
        with open(os.path.join(args.build, "build_times.txt"), "a") as times:
            times.write(f"{name} {state} {seconds:.0f} {cpu:.0f} {max(peaks)} "
                        f"{' '.join(f'{step[1]:.0f} {peak}' for step, peak in zip(steps, peaks))}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/vl")
    parser.add_argument("--jobs", type=int, default=4, help="cores for all builds together")
    parser.add_argument("--parallel", type=int, default=2, help="builds at once")
    parser.add_argument("--opt", default="-O1", help="optimization of the evaluation code")
    parser.add_argument("--lists", default=os.path.join(ROOT, "dv/tests/*.list"))
    parser.add_argument("--only", action="append", help="build only these parameter sets")
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)
    args.parallel = max(1, min(args.parallel, args.jobs))

    # Collect the builds the lists need
    builds = parameter_sets(args.lists)
    if args.only:
        builds = [item for item in builds if config_name(list(item[0])) in args.only]
    print(f"verilate: {len(builds)} builds in {args.build}, {args.parallel} at a time "
          f"on {args.jobs} cores", flush=True)

    newest = newest_source()
    failed = []
    lock = threading.Lock()
    os.makedirs(args.build, exist_ok=True)
    pending = list(enumerate(builds, 1))

    # Take the next build whenever a worker is free
    def worker():
        while True:
            with lock:
                if not pending:
                    return
                number, (overrides, areas) = pending.pop(0)
            build_one(number, len(builds), top_spec(overrides), args, newest, lock, failed)
            link_areas(args.build, overrides, sorted(areas))

    start = time.time()
    threads = [threading.Thread(target=worker) for _ in range(args.parallel)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()

    for name in failed:
        print(f"verilate: failed {name}, see its build.log")
    print(f"verilate: {len(builds) - len(failed)} built, {len(failed)} failed "
          f"in {time.time() - start:.0f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
