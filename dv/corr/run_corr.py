#!/usr/bin/env python3
"""Run the correlator unit bench: generate each scenario, simulate it, check it against the reference."""

import argparse
import os
import shlex
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
HERE = os.path.join(ROOT, "dv", "corr")

# scenario, N_ELEM, N_BEAM, N_TAP, seed
RUNS = [(name, *size, seed) for name in ("basic", "lags", "rules", "jump", "back")
        for size, seed in (((16, 4, 3), 1), ((4, 1, 1), 2), ((32, 4, 5), 3), ((6, 2, 2), 4))]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True, help="simulator command")
    parser.add_argument("--build", default="build/corr")
    args = parser.parse_args()
    failed = []

    def step(tag, command, log):
        with open(log, "w") as handle:
            try:
                return subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                      timeout=900).returncode
            except subprocess.TimeoutExpired:
                return "timeout"

    # Manual window timer
    out = os.path.abspath(os.path.join(args.build, "train_manual"))
    os.makedirs(out, exist_ok=True)
    rc = step("train_manual", shlex.split(args.sim) + ["+incdir+rtl", "rtl/lsbf_train_manual.v",
              "dv/corr/tb_train_manual.sv", "--top", "tb_train_manual", "--seed", "1"],
              os.path.join(out, "sim.log"))
    print(f"corr: {'PASS' if rc == 0 else 'FAIL'} train_manual", flush=True)
    if rc != 0:
        failed.append("train_manual")

    # RAM wrappers
    out = os.path.abspath(os.path.join(args.build, "ram"))
    os.makedirs(out, exist_ok=True)
    rc = step("ram", shlex.split(args.sim) + ["-f", "dv/macros/macros.f", "rtl/lsbf_ram_sp.v",
              "rtl/lsbf_ram_1r1w.v", "dv/sva/lsbf_ram_sva.sv", "dv/corr/tb_ram.sv", "--top", "tb_ram",
              "--seed", "1"], os.path.join(out, "sim.log"))
    print(f"corr: {'PASS' if rc == 0 else 'FAIL'} ram", flush=True)
    if rc != 0:
        failed.append("ram")

    for name, elem, beam, tap, seed in RUNS:
        tag = f"{name}_e{elem}_b{beam}_t{tap}_s{seed}"
        out = os.path.abspath(os.path.join(args.build, tag))
        os.makedirs(out, exist_ok=True)
        gen = step(tag, [sys.executable, os.path.join(HERE, "corr_ref.py"), "gen", name, out, "--elem",
                         str(elem), "--beam", str(beam), "--tap", str(tap), "--seed", str(seed)],
                   os.path.join(out, "gen.log"))
        sim = step(tag, shlex.split(args.sim) + ["-f", "dv/corr/corr.f", "--top", "tb_corr", "--seed",
                                                 str(seed), "-G", f"N_ELEM={elem}", "-G", f"N_BEAM={beam}",
                                                 "-G", f"N_TAP={tap}", f"+DIR={out}"],
                   os.path.join(out, "sim.log")) if gen == 0 else "skipped"
        check = step(tag, [sys.executable, os.path.join(HERE, "corr_ref.py"), "check", out],
                     os.path.join(out, "check.log")) if sim == 0 else "skipped"
        passed = gen == 0 and sim == 0 and check == 0
        print(f"corr: {'PASS' if passed else 'FAIL'} {tag} (gen={gen} sim={sim} check={check})", flush=True)
        if not passed:
            failed.append(tag)

    print(f"corr: {len(RUNS) + 2 - len(failed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
