#!/usr/bin/env python3
"""Equivalence of a routed unit netlist with its RTL"""

import argparse
import glob
import os
import re
import shutil
import subprocess
import sys

CELL_KINDS = ("INVBUF", "AO", "OA", "SIMPLE", "SEQ")
UNKNOWN_FINDINGS = ("x", "undriven", "full_case", "parallel_case")


def libraries(macros):
    """The slow-corner cell libraries and the macros' timing models."""
    lib_dir = os.path.join(os.environ["FLOW_HOME"], "platforms/asap7/lib/NLDM")
    libs = []
    for kind in CELL_KINDS:
        found = sorted(glob.glob(f"{lib_dir}/asap7sc7p5t_{kind}_RVT_SS_nldm_2*.lib*"))
        if len(found) != 1:
            sys.exit(f"equiv: expected one {kind} library in {lib_dir}, found {len(found)}")
        libs.extend(found)
    libs.extend(f"{lib_dir}/{macro}.lib" for macro in macros)
    return libs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--rtl", required=True, help="file list of the RTL")
    parser.add_argument("--netlist", required=True, help="routed netlist")
    parser.add_argument("--stages", required=True, help="stages folder of the synthesis run")
    parser.add_argument("--out", required=True)
    parser.add_argument("--wall", type=int, default=3600)
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("params", nargs="*", help="NAME=VALUE parameters of the top")
    args = parser.parse_args()

    root = os.getcwd()
    work = os.path.realpath(args.out)
    inputs = os.path.join(work, "in")
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(inputs)

    # Copy the netlist and the stages below the working folder
    with open(args.netlist) as handle:
        netlist = handle.read()
    macros = sorted(set(re.findall(r"^\s*(fake\w+)\s", netlist, re.M)))
    shutil.copy(args.netlist, os.path.join(inputs, "net.v"))
    shutil.copytree(args.stages, os.path.join(inputs, "stages"))
    libs = libraries(macros)
    print(f"equiv: {args.top} {' '.join(args.params)}, macros: {' '.join(macros) or 'none'}")

    # Write the reference from the RTL at the same parameters
    with open(args.rtl) as handle:
        words = handle.read().split()
    declared = open(os.path.join(root, "rtl", f"{args.top}.v")).read()
    params = [p for p in args.params
              if re.search(rf"parameter\s+(integer\s+)?{p.split('=')[0]}\b", declared)]
    command = ["gatesyn", "ref", "--top", args.top, "-o", os.path.join(inputs, "ref.v"),
               "--findings", os.path.join(inputs, "ref.found")]
    for lib in libs:
        command += ["--lib", lib]
    for param in params:
        command += ["-G", param]
    for word in words:
        if word.startswith("+incdir+"):
            command += ["-I", os.path.join(root, word[len("+incdir+"):])]
        else:
            command.append(os.path.join(root, word))
    print("equiv: writing the reference")
    result = subprocess.run(command, cwd=work, capture_output=True, text=True)
    with open(os.path.join(work, "ref.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    if result.returncode != 0:
        print(result.stdout + result.stderr)
        print(f"equiv: FAILED, the reference could not be written (exit {result.returncode})")
        return 1

    # Let an unknown value of the RTL take any value only where the reference has one
    kinds = set()
    with open(os.path.join(inputs, "ref.found")) as handle:
        for line in handle:
            if line.strip():
                kinds.add(line.split()[0])
    if "stop" in kinds:
        print("equiv: FAILED, the reference writer stopped")
        return 1
    unknown = sorted(kinds.intersection(UNKNOWN_FINDINGS))
    golden_x = "dont_care" if unknown else "free"
    print(f"equiv: reference findings: {' '.join(sorted(kinds)) or 'none'}; golden_x {golden_x}")

    boxes = "in/ref.v.boxes"
    job = [
        "input_paths:",
        f"  - ['in/ref.v', '{boxes}']",
        f"  - ['in/net.v', '{boxes}']",
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        "liberty_files: [" + ", ".join(f"'{lib}'" for lib in libs) + "]",
        "mode: replace",
        f"golden_x: {golden_x}",
        "coarse_cells: true",
        "clock: ['clk']",
        "hints: ['in/stages']",
        f"budget_wall_s: {args.wall}",
        f"threads: {args.threads}",
        "report_json: report.json",
        "log_file: check.log",
    ]
    if not os.path.exists(os.path.join(work, boxes)):
        job = [line.replace(f"['in/ref.v', '{boxes}']", "'in/ref.v'")
               .replace(f"['in/net.v', '{boxes}']", "'in/net.v'") for line in job]
    with open(os.path.join(work, "job.yaml"), "w") as handle:
        handle.write("\n".join(job) + "\n")

    # Prove the routed netlist against the reference
    print("equiv: checking")
    result = subprocess.run(["eqcheck", "--config", "job.yaml"], cwd=work,
                            capture_output=True, text=True)
    output = result.stdout + result.stderr
    with open(os.path.join(work, "eqcheck.out"), "w") as handle:
        handle.write(output)
    print(output.strip()[-2000:])
    verdicts = {0: "equivalent", 1: "not equivalent", 2: "no answer"}
    verdict = verdicts.get(result.returncode, "refused or not run")
    print(f"equiv: {args.top} exit {result.returncode}, {verdict}")
    return 0 if result.returncode == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
