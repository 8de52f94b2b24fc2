"""Job pool of the test runners"""

import concurrent.futures
import json
import os
import re
import shlex
import subprocess
import threading
import time
import traceback

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


class Case:
    """One simulation case: run() returns a dict with passed, detail and notes."""

    def __init__(self, bench, name, seed, tag, run, xfail=False, cost=60.0, build=None):
        self.bench = bench
        self.name = name
        self.seed = seed
        self.tag = tag
        self.run = run
        self.xfail = xfail
        self.cost = cost
        # Compile of the case without a run: file arguments, top and parameters
        self.build = build

    @property
    def selector(self):
        return f"{self.bench}:{self.name}:{self.seed}"

    def compiles(self, name):
        """Whether the case compiles the RTL file of that name."""
        return self.build is not None and name in rtl_files(self.build[0])

    @property
    def key(self):
        return f"{self.bench}/{self.tag}"

    def matches(self, selector):
        """A selector is a name, name:seed or bench:name:seed."""
        parts = selector.split(":")
        if len(parts) == 1:
            return parts[0] in (self.name, self.tag)
        if len(parts) == 2:
            return parts[0] == self.name and parts[1] == str(self.seed)
        return parts[0] == self.bench and parts[1] == self.name and parts[2] == str(self.seed)


class Slots:
    """Job slots: make's jobserver when the runner runs under make -j, else a plain count."""

    def __init__(self):
        self.read_fd = None
        self.write_fd = None
        self.free_own = True
        self.lock = threading.Lock()
        flags = os.environ.get("MAKEFLAGS", "")
        match = re.search(r"--jobserver-auth=(\S+)", flags)
        if not match:
            return
        auth = match.group(1)
        try:
            if auth.startswith("fifo:"):
                self.read_fd = os.open(auth[5:], os.O_RDWR)
                self.write_fd = self.read_fd
            else:
                read_fd, write_fd = (int(item) for item in auth.split(","))
                os.fstat(read_fd)
                os.fstat(write_fd)
                self.read_fd, self.write_fd = read_fd, write_fd
        except (OSError, ValueError):
            self.read_fd = self.write_fd = None

    @property
    def shared(self):
        return self.read_fd is not None

    def acquire(self):
        if not self.shared:
            return None
        with self.lock:
            if self.free_own:
                self.free_own = False
                return "own"
        return os.read(self.read_fd, 1)

    def release(self, token):
        if token is None:
            return
        if token == "own":
            with self.lock:
                self.free_own = True
            return
        os.write(self.write_fd, token)


def run_step(command, log_path, limit, cwd=ROOT):
    """Run one command into its log. Returns the exit code, 'timeout' or 'not found'."""
    with open(log_path, "w") as log:
        try:
            return subprocess.run(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=limit).returncode
        except subprocess.TimeoutExpired:
            return "timeout"
        except FileNotFoundError:
            return "not found"


def read_text(path):
    try:
        with open(path, errors="replace") as handle:
            return handle.read()
    except OSError:
        return ""


def sim_command(sim, files, top, seed, params=(), extra=(), rtl_dir=None, scratch=None):
    """Simulator command line, with rtl/ paths moved to rtl_dir for a faulty copy."""
    args = list(files) + ["--top", top, "--seed", str(seed)]
    for item in params:
        args += ["-G", item]
    args += list(extra)
    if rtl_dir:
        args = retarget(args, rtl_dir, scratch)
    return shlex.split(sim) + args


def rtl_files(args):
    """Names of the RTL files that file arguments compile, through every file list."""
    names = set()
    pending_list = False
    for arg in args:
        if pending_list:
            names |= list_rtl_files(arg)
            pending_list = False
        elif arg == "-f":
            pending_list = True
        elif arg.startswith("rtl/"):
            names.add(os.path.basename(arg))
    return names


def list_rtl_files(path):
    source = path if os.path.isabs(path) else os.path.join(ROOT, path)
    names = set()
    with open(source) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("-f "):
                names |= list_rtl_files(line[3:].strip())
            elif line.startswith("rtl/"):
                names.add(os.path.basename(line))
    return names


def retarget(args, rtl_dir, scratch):
    """Point rtl/ files, include folders and file lists of a command at another RTL folder."""
    result = []
    pending_list = False
    for arg in args:
        if pending_list:
            result.append(retarget_list(arg, rtl_dir, scratch))
            pending_list = False
        elif arg == "-f":
            result.append(arg)
            pending_list = True
        else:
            result.append(retarget_path(arg, rtl_dir))
    return result


def retarget_path(item, rtl_dir):
    if item == "+incdir+rtl" or item.startswith("+incdir+rtl/"):
        return "+incdir+" + rtl_dir + item[len("+incdir+rtl"):]
    if item.startswith("rtl/"):
        return os.path.join(rtl_dir, item[4:])
    return item


def retarget_list(path, rtl_dir, scratch):
    """Copy a file list, and the lists it names, with rtl/ paths moved."""
    source = path if os.path.isabs(path) else os.path.join(ROOT, path)
    if os.path.abspath(source).startswith(os.path.abspath(rtl_dir) + os.sep):
        return path
    os.makedirs(scratch, exist_ok=True)
    name = os.path.relpath(source, ROOT).replace(os.sep, "__")
    target = os.path.join(scratch, name)
    lines = []
    with open(source) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("-f "):
                lines.append("-f " + retarget_list(line[3:].strip(), rtl_dir, scratch))
            elif line:
                lines.append(retarget_path(line, rtl_dir))
    with open(target + ".tmp", "w") as handle:
        handle.write("\n".join(lines) + "\n")
    os.replace(target + ".tmp", target)
    return target


def load_costs(path):
    try:
        with open(path) as handle:
            return json.load(handle)
    except (OSError, ValueError):
        return {}


def save_costs(path, costs):
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path + ".tmp", "w") as handle:
        json.dump(costs, handle, indent=0, sort_keys=True)
    os.replace(path + ".tmp", path)


def run_cases(cases, jobs, prefix, build, on_result=None):
    """Run cases longest first on the slots. Returns one result per case, in finishing order."""
    costs_path = os.path.join(build, "case_seconds.json")
    costs = load_costs(costs_path)
    ordered = sorted(cases, key=lambda case: -costs.get(case.key, case.cost))
    slots = Slots()
    where = "make's job slots" if slots.shared else "its own jobs"
    print(f"{prefix}: running {len(cases)} cases on up to {jobs} jobs ({where})", flush=True)

    def guarded(case):
        token = slots.acquire()
        start = time.time()
        try:
            result = case.run()
        except Exception:
            lines = traceback.format_exc().strip().splitlines()
            result = {"passed": False, "detail": f"runner crash: {lines[-1]}", "notes": lines}
        finally:
            slots.release(token)
        result.setdefault("notes", [])
        result.setdefault("detail", "")
        result.setdefault("timeout", False)
        result["passed"] = result.get("passed") is True
        result["seconds"] = time.time() - start
        result["case"] = case
        return result

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, jobs)) as pool:
        futures = [pool.submit(guarded, case) for case in ordered]
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            results.append(result)
            case = result["case"]
            costs[case.key] = round(result["seconds"], 1)
            if result["passed"]:
                state = "PASS" if not case.xfail else "PASS (listed as known failure)"
            else:
                state = "FAIL" if not case.xfail else "KNOWN FAILURE"
            detail = f" {result['detail']}" if result["detail"] and not result["passed"] else ""
            print(f"{prefix}: {state:8} {case.bench} {case.tag} ({result['seconds']:.0f} s){detail}",
                  flush=True)
            for line in result["notes"]:
                print(f"{prefix}:          {line}", flush=True)
            if on_result:
                on_result(result)
    save_costs(costs_path, costs)
    return results


def summarize(results, expected, prefix):
    """Print the failures and the count line. Returns the exit code."""
    failed = [result for result in results if not result["passed"] and not result["case"].xfail]
    known = [result for result in results if not result["passed"] and result["case"].xfail]
    missing = expected - len(results)
    for result in known:
        print(f"{prefix}: known failure {result['case'].bench} {result['case'].tag}")
    for result in failed:
        print(f"{prefix}: failed {result['case'].bench} {result['case'].tag} {result['detail']}")
    if missing:
        print(f"{prefix}: {missing} cases gave no result")
    passed = len(results) - len(failed) - len(known)
    print(f"{prefix}: {len(known)} known failures, listed in the known issues")
    print(f"{passed} passed, {len(failed) + missing} failed", flush=True)
    return 1 if failed or missing else 0
