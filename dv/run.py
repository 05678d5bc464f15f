#!/usr/bin/env python3
"""Build and run the cocotb suites on Verilator for the small and large builds."""

import argparse
import ast
import hashlib
import heapq
import itertools
import json
import os
import re
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
from dataclasses import dataclass, field
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]
BUILDS = ("small", "large")
CHECK_LIST = REPO / "rtl" / "rsl_check.f"
KNOWN_ISSUES = REPO / "dv" / "known_issues.txt"
TIMES = REPO / "dv" / "test_times.txt"
SIM_ROOT = REPO / "build" / "sim"
COVERAGE_ROOT = REPO / "build" / "coverage"
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]
MODULE_KEYS = ("TOPLEVEL", "SOURCES", "PARAMETERS", "BUILDS", "EXTRA_SOURCES", "TIMEOUT")

# Scheduling estimates in seconds, and the cores that one model build keeps busy on average
BUILD_SECONDS = 120.0
UNKNOWN_SECONDS = 20.0
SPLIT_SECONDS = 30.0
DEFAULT_TIMEOUT = 900.0
BUILD_CORES = 2


@dataclass
class Run:
    module: Path
    kind: str
    toplevel: str = ""
    sources: tuple = ()
    parameters: tuple = ()
    builds: list = field(default_factory=list)
    timeout: float = 0.0
    variant: str = ""

    @property
    def base(self):
        if self.module.parent.parent.name == "unit":
            return f"{self.module.parent.name}/{self.module.stem}"
        return self.module.stem

    @property
    def name(self):
        return self.base + self.variant

    @property
    def key(self):
        if self.kind == "pytest":
            return "pytest"
        text = json.dumps([self.toplevel, self.sources, self.parameters])
        return f"{self.toplevel}-{hashlib.sha1(text.encode()).hexdigest()[:8]}"

    @property
    def label(self):
        return ",".join(self.builds)


@dataclass
class Result:
    run: Run
    test: str
    passed: bool
    seconds: float = 0.0
    message: str = ""
    skipped: bool = False


# File lists


def read_file_list(path, parameters=None, sources=None):
    parameters = {} if parameters is None else parameters
    sources = [] if sources is None else sources
    tokens = []
    for line in Path(path).read_text().splitlines():
        line = re.sub(r"(//|#).*", "", line)
        tokens += line.split()
    tokens = iter(tokens)
    for token in tokens:
        if token == "-f":
            read_file_list(REPO / next(tokens), parameters, sources)
        elif token.startswith("-G"):
            name, value = token[2:].split("=", 1)
            parameters[name] = value
        elif token.startswith("-") or token.startswith("+"):
            raise SystemExit(f"{path}: unsupported option {token}")
        else:
            sources.append(token)
    return parameters, sources


def declared(paths, kinds="module|interface|package"):
    names = set()
    for path in paths:
        text = (REPO / path).read_text(errors="replace")
        names.update(re.findall(rf"^\s*(?:{kinds})\s+(?:automatic\s+)?(\w+)", text, re.M))
    return names


def checker_sources(design_sources):
    """Checker files whose bind targets exist among the design sources."""
    if not CHECK_LIST.exists():
        return []
    _, listed = read_file_list(CHECK_LIST)
    present = declared(design_sources)
    binds, others = {}, []
    for path in listed:
        text = re.sub(r"//.*", "", (REPO / path).read_text(errors="replace"))
        pairs = re.findall(r"^\s*bind\s+(\w+)\s+(\w+)", text, re.M)
        if pairs:
            binds[path] = pairs
        else:
            others.append(path)
    wanted, chosen = set(), []
    for path, pairs in binds.items():
        if all(target in present for target, _ in pairs):
            chosen.append(path)
            wanted.update(checker for _, checker in pairs)

    # Helpers that the bound checkers instantiate, such as the start-up gate
    modules = {path: declared([path], "module") for path in others}
    while True:
        users = "\n".join(re.sub(r"//.*", "", (REPO / path).read_text(errors="replace")) for path in others if modules[path] & wanted)
        helpers = {name for names in modules.values() for name in names - wanted if re.search(rf"^\s*{name}\b", users, re.M)}
        if not helpers:
            break
        wanted |= helpers

    keep = [path for path in others if not modules[path] or modules[path] & wanted]
    return keep + chosen


def accepted_parameters(toplevel, sources, parameters):
    """Drop -G values that the top does not declare, because Verilator rejects them."""
    for path in sources:
        if not (REPO / path).is_file():
            continue
        text = (REPO / path).read_text(errors="replace")
        match = re.search(rf"^\s*module\s+{toplevel}\b(.*?)\)\s*;", text, re.M | re.S)
        if match:
            header = match.group(1)
            return {name: value for name, value in parameters.items() if re.search(rf"\b{name}\b\s*=", header)}
    return dict(parameters)


# Discovery


def module_settings(path):
    tree = ast.parse(path.read_text(), filename=str(path))
    settings, uses_cocotb = {}, False
    for node in tree.body:
        if isinstance(node, (ast.Import, ast.ImportFrom)):
            names = [alias.name for alias in node.names] if isinstance(node, ast.Import) else [node.module or ""]
            uses_cocotb |= any(name.split(".")[0] == "cocotb" for name in names)
        targets = []
        if isinstance(node, ast.Assign):
            targets = [target.id for target in node.targets if isinstance(target, ast.Name)]
        elif isinstance(node, ast.AnnAssign) and isinstance(node.target, ast.Name) and node.value:
            targets = [node.target.id]
        for name in targets:
            if name in MODULE_KEYS:
                try:
                    settings[name] = ast.literal_eval(node.value)
                except ValueError:
                    raise SystemExit(f"{path}: {name} must be a literal")
    return settings, uses_cocotb


def membership(parameters, build_parameters):
    return [
        build
        for build in BUILDS
        if all(str(build_parameters[build][name]) == str(value) for name, value in parameters.items() if name in build_parameters[build])
    ]


def discover(selected_builds, timeout):
    build_parameters, build_sources = {}, {}
    for build in BUILDS:
        build_parameters[build], build_sources[build] = read_file_list(REPO / "rtl" / f"rsl_{build}.f")

    runs = {}

    def add(run, build):
        key = (run.module, run.key)
        if key not in runs:
            runs[key] = run
        if build not in runs[key].builds:
            runs[key].builds.append(build)

    modules = sorted((REPO / "dv" / "tests").glob("test_*.py")) + sorted((REPO / "dv" / "unit").glob("*/test_*.py"))
    for path in modules:
        settings, uses_cocotb = module_settings(path)
        limit = timeout if timeout is not None else float(settings.get("TIMEOUT", DEFAULT_TIMEOUT))
        top_level = path.parent.name == "tests"
        builds = [build for build in settings.get("BUILDS", BUILDS if not top_level else ()) if build in selected_builds]
        if top_level and "BUILDS" not in settings:
            raise SystemExit(f"{path.relative_to(REPO)}: top-level test without BUILDS")

        if not uses_cocotb or (not top_level and "TOPLEVEL" not in settings):
            for build in builds:
                add(Run(path, "pytest", timeout=limit), build)
            continue

        toplevel = settings.get("TOPLEVEL", "rsl_top")
        for build in builds:
            if top_level:
                sources = build_sources[build] + list(settings.get("EXTRA_SOURCES", []))
                variants = [build_parameters[build]]
            else:
                sources = list(settings.get("SOURCES", []))
                variants = settings.get("PARAMETERS", build_parameters[build])
                if isinstance(variants, dict) and variants and set(variants) <= set(BUILDS):
                    variants = [variants[build]] if build in variants else []
                variants = variants if isinstance(variants, list) else [variants]
                variants = [variant for variant in variants if build in membership(variant, build_parameters)]
            for variant in variants:
                variant = accepted_parameters(toplevel, sources, variant)
                add(Run(path, "cocotb", toplevel, tuple(sources), tuple(sorted(variant.items())), timeout=limit), build)
    return list(runs.values())


# Known issues


def read_known_issues():
    entries = {}
    if KNOWN_ISSUES.exists():
        for line in KNOWN_ISSUES.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                entries[name] = reason.strip()
    return entries


def status(result, entries):
    base = result.run.base
    known = base in entries or f"{base}.{result.test}" in entries
    if result.skipped:
        return "SKIP"
    if result.passed:
        return "XPASS" if known else "PASS"
    return "KNOWN" if known else "FAIL"


# Test times of an earlier run, for the order of the runs


def read_times(path=TIMES):
    tests, modules = {}, {}
    if path.exists():
        for line in path.read_text().splitlines():
            fields = line.split(None, 2)
            if len(fields) < 3 or line.startswith("#"):
                continue
            seconds, label, name = float(fields[0]), fields[1], fields[2]
            tests[(label, name)] = seconds
            module = name.split(".", 1)[0]
            modules[(label, module)] = modules.get((label, module), 0.0) + seconds
    return tests, modules


def write_times(results, path):
    lines = [f"{result.seconds:.1f} {result.run.label} {result.run.name}.{result.test}" for result in results if not result.skipped]
    path.write_text("".join(f"{line}\n" for line in sorted(lines, key=lambda line: -float(line.split()[0]))))


class Scheduler:
    """Worker threads that take the ready task with the highest priority that fits the free cores.
    A task may add tasks."""

    def __init__(self, cores):
        self.cores = self.free = cores
        self.ready = []
        self.order = itertools.count()
        self.pending = 0
        self.errors = []
        self.condition = threading.Condition()

    def add(self, priority, task, weight=1):
        with self.condition:
            heapq.heappush(self.ready, (-priority, next(self.order), min(weight, self.cores), task))
            self.pending += 1
            self.condition.notify_all()

    def take(self):
        for item in sorted(self.ready):
            if item[2] <= self.free:
                self.ready.remove(item)
                heapq.heapify(self.ready)
                self.free -= item[2]
                return item
        return None

    def work(self):
        while True:
            with self.condition:
                item = self.take()
                while item is None and self.pending:
                    self.condition.wait()
                    item = self.take()
                if item is None:
                    return
            try:
                item[3]()
            except Exception as error:
                self.errors.append(error)
            finally:
                with self.condition:
                    self.free += item[2]
                    self.pending -= 1
                    self.condition.notify_all()

    def run(self):
        threads = [threading.Thread(target=self.work) for _ in range(self.cores)]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()
        if self.errors:
            raise self.errors[0]


# Build and run


def build_model(run, jobs, coverage=False):
    """Builds in a session of its own, like the test processes. The kernel shares the cores between
    sessions, so a build left in the session of this script would get one test's share at most."""
    build_dir = SIM_ROOT / run.key
    build_dir.mkdir(parents=True, exist_ok=True)
    spec = {"toplevel": run.toplevel, "sources": run.sources, "parameters": run.parameters, "jobs": jobs, "coverage": coverage, "sim_root": str(SIM_ROOT)}
    command = [sys.executable, str(Path(__file__).resolve()), "--build-child", json.dumps(spec)]
    error_path = build_dir / "build_error.txt"
    error_path.unlink(missing_ok=True)
    if execute(command, None, build_dir / "build_child.log") == 0:
        return ""
    if error_path.exists():
        return error_path.read_text(errors="replace").strip()
    return "\n".join(["the build stopped without a message"] + (build_dir / "build_child.log").read_text(errors="replace").splitlines()[-15:])


def build_child(spec):
    global SIM_ROOT
    SIM_ROOT = Path(spec["sim_root"])
    run = Run(REPO, "cocotb", spec["toplevel"], tuple(spec["sources"]), tuple(map(tuple, spec["parameters"])))

    # Verilator compiles the models at -Os, which spends more than ten minutes of one core on a single file
    # of the large coverage model. At -O1 that file takes seconds and the tests run about 5% slower.
    os.environ["MAKEFLAGS"] = (os.environ.get("MAKEFLAGS", "") + " OPT_FAST=-O1").strip()
    error = build_in_process(run, spec["jobs"], spec["coverage"])
    if error:
        (SIM_ROOT / run.key / "build_error.txt").write_text(error)
    return 1 if error else 0


def build_in_process(run, jobs, coverage=False):
    try:
        from cocotb_tools import runner as cocotb_runner
    except ImportError as error:
        return f"cocotb is not installed ({error})"

    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = jobs
    missing = [path for path in run.sources if not (REPO / path).is_file()]
    if missing:
        return f"missing source {missing[0]}"
    design = [REPO / path for path in run.sources]
    checkers = [REPO / path for path in checker_sources(run.sources) if path not in run.sources]
    build_dir = SIM_ROOT / run.key
    build_dir.mkdir(parents=True, exist_ok=True)
    simulator = cocotb_runner.get_runner("verilator")
    try:
        simulator.build(
            sources=design + checkers,
            hdl_toplevel=run.toplevel,
            parameters=dict(run.parameters),
            build_args=["--assert", "-Wno-fatal", "-j", str(jobs), "--x-assign", "unique", "--x-initial", "unique"]
            + (COVERAGE_ARGS if coverage else []),
            build_dir=build_dir,
            log_file=build_dir / "build.log",
        )
    except (RuntimeError, SystemExit, ValueError) as error:
        tail = (build_dir / "build.log").read_text(errors="replace").splitlines()[-15:] if (build_dir / "build.log").exists() else []
        return "\n".join([str(error)] + tail)
    return ""


def list_child(module_name):
    """Prints the tests of a module as cocotb would find them, with their skip flags."""
    import importlib

    from cocotb.regression import Test, TestGenerator

    module = importlib.import_module(module_name)
    for item in vars(module).values():
        tests = [item] if isinstance(item, Test) else item.generate_tests() if isinstance(item, TestGenerator) else []
        for test in tests:
            print("test " + json.dumps([test.fullname, bool(test.skip)]))


def child(spec):
    """Runs inside its own process so that a hung simulator can be killed."""
    from cocotb_tools import runner as cocotb_runner

    for path in (str(REPO), str(REPO / "dv"), spec["module_dir"]):
        if path not in sys.path:
            sys.path.insert(0, path)
    if spec.get("list"):
        return list_child(spec["module"])
    simulator = cocotb_runner.get_runner("verilator")
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{spec['seed']}"]
    if spec.get("coverage"):
        plusargs.append(f"+verilator+coverage+file+{spec['coverage']}")

    # Flops and memories start from seeded random values, so no test can lean on power-up zeros
    simulator.test(
        test_module=spec["module"],
        hdl_toplevel=spec["toplevel"],
        hdl_toplevel_lang="verilog",
        build_dir=spec["build_dir"],
        test_dir=spec["test_dir"],
        results_xml=spec["results"],
        seed=spec["seed"],
        test_filter=spec["test_filter"],
        plusargs=plusargs,
        extra_env={"RSL_BUILD": spec["build"]},
    )


def execute(command, timeout, log_path, env=None):
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, cwd=REPO, stdout=log, stderr=subprocess.STDOUT, start_new_session=True, env=env)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def parse_results(path, run):
    results = []
    for case in ElementTree.parse(path).getroot().iter("testcase"):
        failure = case.find("failure")
        if failure is None:
            failure = case.find("error")
        skipped = case.find("skipped") is not None and failure is None
        message = "" if failure is None else (failure.get("message") or failure.tag)
        results.append(Result(run, case.get("name"), failure is None, float(case.get("time", 0) or 0), message, skipped))
    return results


def test_dir_of(run, test=""):
    if not test:
        return SIM_ROOT / run.key / run.module.stem
    return SIM_ROOT / run.key / re.sub(r"[^\w=.-]", "_", test)


def cocotb_spec(run, seed, test_dir, test_filter):
    return {
        "module": run.module.stem,
        "module_dir": str(run.module.parent),
        "toplevel": run.toplevel,
        "build_dir": str(SIM_ROOT / run.key),
        "test_dir": str(test_dir),
        "results": str(test_dir / "results.xml"),
        "seed": seed,
        "test_filter": test_filter or None,
        "build": run.builds[0],
    }


def module_env(run):
    return dict(os.environ, RSL_BUILD=run.builds[0], PYTHONPATH=os.pathsep.join([str(run.module.parent), str(REPO / "dv"), str(REPO)]))


def list_tests(run, seed):
    """Full names and skip flags of the tests in a cocotb module, or None when they cannot be listed."""
    test_dir = SIM_ROOT / run.key / (run.module.stem + ".list")
    test_dir.mkdir(parents=True, exist_ok=True)
    spec = dict(cocotb_spec(run, seed, test_dir, ""), list=True)
    command = [sys.executable, str(Path(__file__).resolve()), "--child", json.dumps(spec)]
    if execute(command, 300, test_dir / "list.log", module_env(run)) != 0:
        return None
    lines = (test_dir / "list.log").read_text(errors="replace").splitlines()
    tests = [tuple(json.loads(line[5:])) for line in lines if line.startswith("test ")]
    return tests or None


def run_module(run, seed, test_filter, coverage=False, test=""):
    """Runs a module, or only its test with the full name test, in a test directory of its own."""
    test_dir = test_dir_of(run, test)
    test_dir.mkdir(parents=True, exist_ok=True)
    if test:
        test_filter = "^" + re.escape(test) + "$"
    results_path = test_dir / "results.xml"
    results_path.unlink(missing_ok=True)
    log_path = test_dir / "run.log"
    env = module_env(run)

    if run.kind == "pytest":
        command = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", f"--junitxml={results_path}", str(run.module)]
        if test_filter:
            command += ["-k", test_filter]
    else:
        spec = cocotb_spec(run, seed, test_dir, test_filter)
        if coverage:
            spec["coverage"] = str(test_dir / "coverage.dat")
            (test_dir / "coverage.dat").unlink(missing_ok=True)
        command = [sys.executable, str(Path(__file__).resolve()), "--child", json.dumps(spec)]

    start = time.monotonic()
    code = execute(command, run.timeout, log_path, env)
    elapsed = time.monotonic() - start

    results = parse_results(results_path, run) if results_path.exists() else []
    log = log_path.read_text(errors="replace")
    reasons = re.findall(r"^.*(?:Assertion failed|\$stop|\$fatal|%Error).*$", log, re.M)
    see = f"see {log_path.relative_to(REPO)}"
    stopped = [result for result in results if "ended prematurely" in result.message]
    if stopped:
        stopped[0].message = reasons[0].strip() if reasons else stopped[0].message
        for result in stopped[1:]:
            result.message = "not run, the simulator had stopped"
    if code is None:
        results.append(Result(run, "timeout", False, elapsed, f"killed after {run.timeout:.0f} s, {see}"))
    elif not results:
        results.append(Result(run, "crash", False, elapsed, f"{reasons[0].strip() if reasons else f'no results (exit {code})'}, {see}"))
    elif code != 0 and all(result.passed for result in results) and run.kind == "cocotb":
        results.append(Result(run, "crash", False, elapsed, f"simulator exit {code}, {see}"))
    return results


def write_junit(results, path):
    suite = ElementTree.Element("testsuite", name="rsl", tests=str(len(results)), failures=str(sum(not r.passed for r in results)))
    for result in results:
        case = ElementTree.SubElement(
            suite, "testcase", classname=f"{result.run.label}.{result.run.name}", name=result.test, time=f"{result.seconds:.3f}"
        )
        if result.skipped:
            ElementTree.SubElement(case, "skipped")
        elif not result.passed:
            ElementTree.SubElement(case, "failure", message=result.message)
    path.parent.mkdir(parents=True, exist_ok=True)
    root = ElementTree.Element("testsuites")
    root.append(suite)
    ElementTree.ElementTree(root).write(path, encoding="unicode", xml_declaration=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", choices=BUILDS, action="append", help="build to run (default both)")
    parser.add_argument("--filter", default="", help="regex on the module path, then optionally ::TEST as a regex on test names")
    parser.add_argument("--list", action="store_true", help="list the runs without building")
    cores = len(os.sched_getaffinity(0))
    parser.add_argument("--jobs", type=int, default=min(cores, 4), help="compile jobs per model")
    parser.add_argument("--parallel", type=int, default=cores, help="cores for builds and test processes")
    parser.add_argument("--seed", default="1", help="seed for cocotb and for the initial state of the model")
    parser.add_argument("--timeout", type=float, help="wall-clock limit per module in seconds, in place of the module's own TIMEOUT")
    parser.add_argument("--long", action="store_true", help="set RSL_LONG=1 for the long variants that CI leaves out")
    parser.add_argument("--coverage", action="store_true", help="build with line and user coverage into build/coverage, pytest modules still run")
    parser.add_argument("--no-split", action="store_true", help="run every module in one process, which stops at the first failed assertion")
    parser.add_argument("--child", help=argparse.SUPPRESS)
    parser.add_argument("--build-child", help=argparse.SUPPRESS)
    args = parser.parse_args()

    if args.child:
        child(json.loads(args.child))
        return 0
    if args.build_child:
        return build_child(json.loads(args.build_child))
    if args.long:
        os.environ["RSL_LONG"] = "1"

    # Coverage models live apart, because the model key does not see the build options
    global SIM_ROOT
    if args.coverage:
        SIM_ROOT = COVERAGE_ROOT / "sim"

    module_filter, _, test_filter = args.filter.partition("::")
    runs = [run for run in discover(args.build or BUILDS, args.timeout) if re.search(module_filter, str(run.module.relative_to(REPO)))]
    variants = {}
    for run in runs:
        variants.setdefault(run.module, []).append(run)
    for group in variants.values():
        if len(group) > 1 and group[0].module.parent.parent.name == "unit":
            for run in group:
                run.variant = "[" + ",".join(f"{name}={value}" for name, value in run.parameters) + "]"

    if args.list:
        for run in runs:
            print(f"{run.label:11} {run.kind:6} {run.module.relative_to(REPO)}  {run.toplevel} {dict(run.parameters) or ''}")
        return 0
    if not runs:
        print("no test modules selected")
        return 1

    groups = {}
    for run in runs:
        groups.setdefault(run.key, []).append(run)
    test_times, module_times = read_times()
    order = {id(run): index for index, run in enumerate(runs)}
    outcomes, data_files = [], []
    scheduler = Scheduler(args.parallel)
    began = time.monotonic()

    def module_seconds(run):
        return module_times.get((run.label, run.name), UNKNOWN_SECONDS)

    def finish(run, part, outcome, seconds):
        outcomes.append(((order[id(run)], part), outcome))
        name = str(run.module.relative_to(REPO)) + (f"::{outcome[0].test}" if part[1] else "")
        print(f"done   {run.label:11} {name}  {seconds:.0f} s", flush=True)

    def run_part(run, part=(0, "")):
        start = time.monotonic()
        data_files.append((run, test_dir_of(run, part[1]) / "coverage.dat"))
        finish(run, part, run_module(run, args.seed, test_filter, args.coverage, part[1]), time.monotonic() - start)

    def run_split(run):
        # Each test in a process of its own, so that one long module does not hold up the end of the run.
        # A filter makes cocotb run a test that is marked skip, so the skip is honoured here instead.
        tests = [(name, skip) for name, skip in list_tests(run, args.seed) or () if re.search(test_filter, name)]
        if not tests:
            return run_part(run)
        for index, (name, skip) in enumerate(tests):
            short = name.split(".", 1)[1]
            if skip:
                finish(run, (index, name), [Result(run, short, True, skipped=True)], 0.0)
                continue
            seconds = test_times.get((run.label, f"{run.name}.{short}"), UNKNOWN_SECONDS)
            scheduler.add(seconds, lambda run=run, part=(index, name): run_part(run, part))

    def split(run):
        return run.kind == "cocotb" and module_seconds(run) >= SPLIT_SECONDS and not args.no_split

    def start_runs(group):
        for run in group:
            if split(run):
                scheduler.add(module_seconds(run), lambda run=run: run_split(run))
            else:
                scheduler.add(module_seconds(run), lambda run=run: run_part(run))

    def build_group(group):
        first = group[0]
        start = time.monotonic()
        print(f"build  {first.key}  {first.toplevel} {dict(first.parameters)}", flush=True)
        error = build_model(first, args.jobs, args.coverage)
        print(f"built  {first.key}  {time.monotonic() - start:.0f} s{'  failed' if error else ''}", flush=True)
        if not error:
            return start_runs(group)
        for run in group:
            data_files.append((run, test_dir_of(run) / "coverage.dat"))
            outcomes.append(((order[id(run)], (0, "")), [Result(run, "build", False, 0.0, error)]))

    def longest(run):
        if not split(run):
            return module_seconds(run)
        return max((seconds for (label, name), seconds in test_times.items() if label == run.label and name.startswith(run.name + ".")), default=UNKNOWN_SECONDS)

    # Longest path first: a build goes ahead of the runs shorter than itself and the longest run it leads to.
    # Compiler jobs would otherwise outnumber the cores several times over in the first minutes.
    for group in groups.values():
        if group[0].kind == "cocotb":
            scheduler.add(BUILD_SECONDS + max(map(longest, group)), lambda group=group: build_group(group), BUILD_CORES)
        else:
            start_runs(group)
    scheduler.run()
    print(f"\nsuite wall time {time.monotonic() - began:.0f} s")
    results = [result for _, outcome in sorted(outcomes, key=lambda item: item[0]) for result in outcome]

    write_junit(results, SIM_ROOT / "results.xml")
    write_times(results, SIM_ROOT / "test_times.txt")
    if args.coverage:
        # One list of data files per build, for a report per build. A filtered run adds to the list,
        # so that one module can be run again without the others.
        for build in args.build or BUILDS:
            manifest = SIM_ROOT / f"coverage_files_{build}.txt"
            expected = sorted(str(path.relative_to(REPO)) for run, path in data_files if run.kind == "cocotb" and build in run.builds)
            if args.filter and manifest.exists():
                expected = sorted(set(manifest.read_text().split()) | set(expected))
            manifest.write_text("".join(f"{path}\n" for path in expected))

    entries = read_known_issues()
    counts = {name: 0 for name in ("PASS", "FAIL", "KNOWN", "XPASS", "SKIP")}
    print()
    for result in results:
        outcome = status(result, entries)
        counts[outcome] += 1
        line = f"{outcome:6} {result.run.label:11} {result.run.name}.{result.test}  {result.seconds:.1f} s"
        if not result.passed and result.message:
            line += "  " + result.message.splitlines()[0]
        print(line)
        if outcome == "FAIL" and "\n" in result.message:
            print("       " + "\n       ".join(result.message.splitlines()[1:]))

    print("\n" + "  ".join(f"{count} {name.lower()}" for name, count in counts.items()) + f"  ({SIM_ROOT.relative_to(REPO)}/results.xml)")
    if counts["XPASS"]:
        print("tests listed in dv/known_issues.txt now pass (XPASS): their entries can go")
    return 1 if counts["FAIL"] else 0


if __name__ == "__main__":
    sys.exit(main())
