#!/usr/bin/env python3
"""Unit testbench runner"""

import argparse
import os
import shlex
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from runner import ROOT, Case, read_text, run_cases, run_step, sim_command, summarize  # noqa: E402

BENCHES = ["recip", "solver", "corr", "gen", "tx", "geo", "ho", "trk"]

# Random start state module of each bench whose list names no module
RINIT_MODULE = {"gen": "lsbf_coef_gen", "tx": "lsbf_spreader", "geo": "lsbf_geometry"}

# Wall-clock limits per simulation in seconds; a time-out fails the case
LIMITS = {"recip": 1800, "solver": 1800, "corr": 900, "gen": 600, "tx": 900, "geo": 900}
LIST_LIMIT = 1200


def list_lines(path):
    """Fields of each entry of a list, with the line number for messages."""
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if line:
                yield number, line.split()


def parse_flags(path, number, text, allowed):
    flags = [] if text == "-" else text.split(",")
    for flag in flags:
        if flag.split(":", 1)[0] not in allowed:
            raise SystemExit(f"{path}:{number}: unknown flag {flag!r}")
    return flags


def params_of(path, number, text):
    items = [] if text == "-" else text.split(",")
    for item in items:
        if "=" not in item:
            raise SystemExit(f"{path}:{number}: expected KEY=VALUE parameters, got {text!r}")
    return items


def read_plain_list(path):
    """Entries 'name seed parameters flags' of the corr, gen, geo and tx lists."""
    entries = []
    for number, fields in list_lines(path):
        if len(fields) != 4:
            raise SystemExit(f"{path}:{number}: expected 'name seed parameters flags', got {fields}")
        name, seed, params, flags = fields
        entries.append({"name": name, "seed": int(seed), "params": params_of(path, number, params),
                        "xfail": "xfail" in parse_flags(path, number, flags, {"xfail"})})
    return entries


def suffix(params):
    return "".join("_" + item.replace("=", "") for item in params)


def rinit_args(args, seed, module):
    return shlex.split(args.rinit.replace("{seed}", str(seed)).replace("{module}", module))


class Context:
    """Where a case runs: the build folder, and the RTL copy of a deliberate fault if any."""

    def __init__(self, args):
        self.args = args
        self.rtl_dir = getattr(args, "rtl_dir", None)
        self.scratch = os.path.join(args.build, "lists")

    def logdir(self, bench, tag):
        folder = os.path.join(self.args.build, bench, tag)
        os.makedirs(folder, exist_ok=True)
        return folder

    def sim(self, files, top, seed, params=(), extra=()):
        return sim_command(self.args.sim, files, top, seed, params, extra, self.rtl_dir, self.scratch)


# Reciprocal unit

def recip_cases(ctx):
    cases = []
    for width in (24, 8, 32):
        tag = f"recip_w{width}"

        def run(width=width, tag=tag):
            logdir = ctx.logdir("recip", tag)
            log_path = os.path.join(logdir, "sim.log")
            command = ctx.sim(["rtl/lsbf_recip.v", "dv/solver/tb_recip.sv"], "tb_recip", ctx.args.seed,
                              [f"W={width}"])
            code = run_step(command, log_path, LIMITS["recip"])
            summary = [line for line in read_text(log_path).splitlines() if line.startswith("recip W=")]
            passed = code == 0 and len(summary) == 1 and summary[0].endswith(" 0 errors")
            return {"passed": passed, "timeout": code == "timeout", "notes": summary[:1],
                    "detail": f"exit {code}, {summary[0] if summary else 'no summary'}, log {log_path}"}

        cases.append(Case("recip", tag, ctx.args.seed, tag, run, cost=20,
                          build=(["rtl/lsbf_recip.v", "dv/solver/tb_recip.sv"], "tb_recip", [f"W={width}"])))
    return cases


# Weight solver

def solver_cases(ctx):
    path = os.path.join(ROOT, "dv/solver/solver.list")
    cases = []
    for number, fields in list_lines(path):
        if len(fields) != 4:
            raise SystemExit(f"{path}:{number}: expected 'name seed size flags', got {fields}")
        name, seed, size, flags = fields
        xfail = "xfail" in parse_flags(path, number, flags, {"xfail"})
        n_elem, _, n_beam = size.partition(":")
        params = [f"N_ELEM={n_elem}"] + ([f"N_BEAM={n_beam}"] if n_beam else [])
        tag = f"{name}_n{size.replace(':', 'b')}_s{seed}"

        def run(name=name, seed=int(seed), params=params, tag=tag):
            logdir = ctx.logdir("solver", tag)
            log_path = os.path.join(logdir, "sim.log")
            command = ctx.sim(["-f", "dv/solver/tb_solver.f"], "tb_solver", seed, params, [f"+TEST={name}"])
            code = run_step(command, log_path, LIMITS["solver"])
            lines = read_text(log_path).splitlines()
            passed = code == 0 and any(line.startswith("PASS") for line in lines)
            return {"passed": passed, "timeout": code == "timeout",
                    "notes": [line for line in lines if line.startswith("MEASURE")],
                    "detail": f"exit {code}, log {log_path}"}

        cost = 40 + 4 * int(n_elem)
        cases.append(Case("solver", name, int(seed), tag, run, xfail, cost,
                          build=(["-f", "dv/solver/tb_solver.f"], "tb_solver", params)))
    return cases


# Training correlator, its window timer and the RAM wrappers

def corr_cases(ctx):
    cases = []
    fixed = {
        "train_manual": (["+incdir+rtl", "rtl/lsbf_train_manual.v", "dv/corr/tb_train_manual.sv"],
                         "tb_train_manual"),
        "ram": (["-f", "dv/macros/macros.f", "rtl/lsbf_ram_sp.v", "rtl/lsbf_ram_1r1w.v",
                 "dv/sva/lsbf_ram_sva.sv", "dv/corr/tb_ram.sv"], "tb_ram"),
    }
    for tag, (files, top) in fixed.items():

        def run(tag=tag, files=files, top=top):
            logdir = ctx.logdir("corr", tag)
            code = run_step(ctx.sim(files, top, 1), os.path.join(logdir, "sim.log"), LIMITS["corr"])
            return {"passed": code == 0, "timeout": code == "timeout",
                    "detail": f"exit {code}, log {logdir}/sim.log"}

        cases.append(Case("corr", tag, 1, tag, run, cost=15, build=(files, top, [])))

    reference = os.path.join(ROOT, "dv/corr/corr_ref.py")
    for entry in read_plain_list(os.path.join(ROOT, "dv/corr/corr.list")):
        size = dict(item.split("=", 1) for item in entry["params"])
        tag = f"{entry['name']}_e{size['N_ELEM']}_b{size['N_BEAM']}_t{size['N_TAP']}_s{entry['seed']}"

        def run(entry=entry, size=size, tag=tag):
            out = ctx.logdir("corr", tag)
            generate = run_step([sys.executable, reference, "gen", entry["name"], out,
                                 "--elem", size["N_ELEM"], "--beam", size["N_BEAM"], "--tap", size["N_TAP"],
                                 "--seed", str(entry["seed"])], os.path.join(out, "gen.log"), LIMITS["corr"])
            sim = check = "skipped"
            if generate == 0:
                sim = run_step(ctx.sim(["-f", "dv/corr/corr.f"], "tb_corr", entry["seed"], entry["params"],
                                       [f"+DIR={out}"]), os.path.join(out, "sim.log"), LIMITS["corr"])
            if sim == 0:
                check = run_step([sys.executable, reference, "check", out], os.path.join(out, "check.log"),
                                 LIMITS["corr"])
            return {"passed": generate == 0 and sim == 0 and check == 0,
                    "timeout": "timeout" in (generate, sim, check),
                    "detail": f"gen={generate} sim={sim} check={check} logs in {out}"}

        cost = 20 + 2 * int(size["N_ELEM"]) * int(size["N_BEAM"])
        cases.append(Case("corr", entry["name"], entry["seed"], tag, run, entry["xfail"], cost,
                          build=(["-f", "dv/corr/corr.f"], "tb_corr", entry["params"])))
    return cases


# Generator and geometry: simulate, then check the log folder

def logged_cases(ctx, bench, files, top, checker):
    cases = []
    for entry in read_plain_list(os.path.join(ROOT, f"dv/{bench}/{bench}.list")):
        name = entry["name"]
        test = name[:-len("_rinit")] if name.endswith("_rinit") else name
        tag = f"{name}_s{entry['seed']}{suffix(entry['params'])}"

        def run(entry=entry, name=name, test=test, tag=tag):
            logdir = ctx.logdir(bench, tag)
            extra = [f"+TEST={test}", f"+LOGDIR={logdir}"]
            if name.endswith("_rinit"):
                extra += rinit_args(ctx.args, entry["seed"], RINIT_MODULE[bench])
            sim = run_step(ctx.sim(files, top, entry["seed"], entry["params"], extra),
                           os.path.join(logdir, "sim.log"), LIMITS[bench])
            check = run_step([sys.executable, os.path.join(ROOT, checker), logdir],
                             os.path.join(logdir, "check.log"), LIMITS[bench])
            return {"passed": sim == 0 and check == 0, "timeout": "timeout" in (sim, check),
                    "detail": f"sim={sim} check={check} logs in {logdir}"}

        cost = 60 if "N_ELEM=32" in entry["params"] or "N_MAST=256" in entry["params"] else 30
        cases.append(Case(bench, name, entry["seed"], tag, run, entry["xfail"], cost,
                          build=(files, top, entry["params"])))
    return cases


def gen_cases(ctx):
    return logged_cases(ctx, "gen", ["-f", "dv/gen/gen.f"], "tb_coef_gen", "dv/gen/check_gen.py")


def geo_cases(ctx):
    return logged_cases(ctx, "geo", ["-f", "dv/geo/geo.f"], "tb_geo", "dv/geo/check_geo.py")


# Transmit path: simulate, then check its sample log

def tx_cases(ctx):
    cases = []
    for entry in read_plain_list(os.path.join(ROOT, "dv/tx/tx.list")):
        tag = f"{entry['name']}_s{entry['seed']}"

        def run(entry=entry, tag=tag):
            logdir = ctx.logdir("tx", tag)
            log = os.path.join(logdir, "tx_unit.log")
            extra = [f"+LOG={log}", "-G", f"CYCLES={ctx.args.cycles}"]
            if entry["name"].endswith("_rinit"):
                extra += rinit_args(ctx.args, entry["seed"], RINIT_MODULE["tx"])
            sim = run_step(ctx.sim(["-f", "dv/tx/tx.f"], "tb_tx", entry["seed"], entry["params"], extra),
                           os.path.join(logdir, "sim.log"), LIMITS["tx"])
            if sim != 0:
                return {"passed": False, "timeout": sim == "timeout",
                        "detail": f"simulation exit {sim}, see {logdir}/sim.log"}
            check_log = os.path.join(logdir, "check.log")
            check = run_step([sys.executable, os.path.join(ROOT, "dv/tx/check_tx.py"), log], check_log,
                             LIMITS["tx"])
            summary = read_text(check_log).strip().splitlines()
            return {"passed": check == 0, "timeout": check == "timeout", "notes": summary[:1],
                    "detail": f"check exit {check}, see {check_log}"}

        cost = 90 if "N_ELEM=32" in entry["params"] else 45
        cases.append(Case("tx", entry["name"], entry["seed"], tag, run, entry["xfail"], cost,
                          build=(["-f", "dv/tx/tx.f"], "tb_tx", entry["params"])))
    return cases


# Scheduler and tracker: lists of 'files top name seed plusargs flags'

def read_bench_list(path):
    tests = []
    for number, fields in list_lines(path):
        if len(fields) != 6:
            raise SystemExit(f"{path}:{number}: expected 'files top name seed plusargs flags'")
        files, top, name, seed, plusargs, flags = fields
        items = [] if plusargs == "-" else plusargs.split(",")
        flags = parse_flags(path, number, flags, {"xfail", "rinit"})
        tests.append({"files": files, "top": top, "name": name, "seed": int(seed),
                      "params": [item for item in items if item.startswith("N_")],
                      "plusargs": [item for item in items if not item.startswith("N_")],
                      "xfail": "xfail" in flags,
                      "rinit": [flag.split(":", 1)[1] for flag in flags if flag.startswith("rinit:")]})
    return tests


def bench_list_cases(ctx, bench, path):
    cases = []
    for test in read_bench_list(path):
        tag = f"{test['name']}_s{test['seed']}" + suffix(test["params"] + test["plusargs"])
        if test["rinit"]:
            tag += "_rinit"

        def run(test=test, tag=tag):
            logdir = ctx.logdir(bench, tag)
            log_path = os.path.join(logdir, "sim.log")
            extra = [f"+TEST={test['name']}"] + ["+" + item for item in test["plusargs"]]
            if test["rinit"]:
                extra += rinit_args(ctx.args, test["seed"], test["rinit"][0])
            code = run_step(ctx.sim(["-f", test["files"]], test["top"], test["seed"], test["params"], extra),
                            log_path, LIST_LIMIT)
            text = read_text(log_path)
            passed = code == 0 and f"PASS {test['name']}" in text and "ERROR" not in text
            notes = [line.strip() for line in text.splitlines() if "rms" in line or "handovers" in line]
            return {"passed": passed, "timeout": code == "timeout", "notes": notes,
                    "detail": f"exit {code}, log {log_path}"}

        cost = 120 if "10ms" in test["name"] or "pass" in test["name"] else 40
        cases.append(Case(bench, test["name"], test["seed"], tag, run, test["xfail"], cost,
                          build=(["-f", test["files"]], test["top"], test["params"])))
    return cases


def list_bench(path):
    return os.path.splitext(os.path.basename(path))[0]


def ho_cases(ctx):
    return [case for path in ctx.args.lists if list_bench(path) != "trk"
            for case in bench_list_cases(ctx, list_bench(path), path)]


def trk_cases(ctx):
    return [case for path in ctx.args.lists if list_bench(path) == "trk"
            for case in bench_list_cases(ctx, "trk", path)]


MAKERS = {"recip": recip_cases, "solver": solver_cases, "corr": corr_cases, "gen": gen_cases,
          "tx": tx_cases, "geo": geo_cases, "ho": ho_cases, "trk": trk_cases}


def add_arguments(parser):
    parser.add_argument("--sim", required=True, help="simulator command that compiles and runs")
    parser.add_argument("--rinit", default="",
                        help="random start state options, {seed} and {module} replaced")
    parser.add_argument("--seed", type=int, default=1, help="seed of the reciprocal bench")
    parser.add_argument("--cycles", type=int, default=4000, help="cycles of each transmit run")
    parser.add_argument("--list", dest="lists", action="append", default=[],
                        help="scheduler or tracker list, named by its file (ho.list, trk.list)")


def finish_arguments(args):
    args.build = os.path.abspath(args.build)
    args.lists = args.lists or [os.path.join(ROOT, "dv/ho/ho.list"), os.path.join(ROOT, "dv/trk/trk.list")]


def cases(args, benches=None, selectors=()):
    """Every case of the named benches, or of all benches, narrowed to the selectors."""
    ctx = Context(args)
    selected = []
    for bench in benches or BENCHES:
        selected += MAKERS[bench](ctx)
    if selectors:
        selected = [case for case in selected if any(case.matches(item) for item in selectors)]
    needs_rinit = [case for case in selected if "rinit" in case.tag]
    if needs_rinit and not args.rinit:
        raise SystemExit(f"units: {needs_rinit[0].tag} starts from random state and needs --rinit")
    return selected


def main(argv=None):
    parser = argparse.ArgumentParser(description="Run the unit testbenches in one job pool")
    add_arguments(parser)
    parser.add_argument("--build", default=os.path.join(ROOT, "build/units"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--bench", action="append", choices=BENCHES, help="run only these benches")
    parser.add_argument("names", nargs="*", help="name, name:seed or bench:name:seed of the cases to run")
    args = parser.parse_args(argv)
    finish_arguments(args)
    selected = cases(args, args.bench, args.names)
    if not selected:
        print("units: no case selected")
        return 1
    results = run_cases(selected, args.jobs, "units", args.build)
    return summarize(results, len(selected), "units")


if __name__ == "__main__":
    sys.exit(main())
