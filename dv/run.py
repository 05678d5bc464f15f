#!/usr/bin/env python3
"""Build and run the cocotb suites on Verilator for the small and large builds."""

import argparse
import ast
import hashlib
import json
import os
import re
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from dataclasses import dataclass, field
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]
BUILDS = ("small", "large")
CHECK_LIST = REPO / "rtl" / "rsl_check.f"
KNOWN_ISSUES = REPO / "dv" / "known_issues.txt"
SIM_ROOT = REPO / "build" / "sim"
COVERAGE_ROOT = REPO / "build" / "coverage"
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]
MODULE_KEYS = ("TOPLEVEL", "SOURCES", "PARAMETERS", "BUILDS", "EXTRA_SOURCES", "TIMEOUT")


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
    keep = [path for path in others if not declared([path], "module") or declared([path], "module") & wanted]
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
        limit = float(settings.get("TIMEOUT", timeout))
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


# Build and run


def build_model(run, jobs, coverage=False):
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


def child(spec):
    """Runs inside its own process so that a hung simulator can be killed."""
    from cocotb_tools import runner as cocotb_runner

    for path in (str(REPO), str(REPO / "dv"), spec["module_dir"]):
        if path not in sys.path:
            sys.path.insert(0, path)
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


def run_module(run, seed, test_filter, coverage=False):
    test_dir = SIM_ROOT / run.key / run.module.stem
    test_dir.mkdir(parents=True, exist_ok=True)
    results_path = test_dir / "results.xml"
    results_path.unlink(missing_ok=True)
    log_path = test_dir / "run.log"
    env = dict(os.environ, RSL_BUILD=run.builds[0], PYTHONPATH=os.pathsep.join([str(run.module.parent), str(REPO / "dv"), str(REPO)]))

    if run.kind == "pytest":
        command = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", f"--junitxml={results_path}", str(run.module)]
        if test_filter:
            command += ["-k", test_filter]
    else:
        spec = {
            "module": run.module.stem,
            "module_dir": str(run.module.parent),
            "toplevel": run.toplevel,
            "build_dir": str(SIM_ROOT / run.key),
            "test_dir": str(test_dir),
            "results": str(results_path),
            "seed": seed,
            "test_filter": test_filter or None,
            "build": run.builds[0],
        }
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
    parser.add_argument("--parallel", type=int, default=max(1, cores // 4), help="models built and run at once")
    parser.add_argument("--seed", default="1", help="seed for cocotb and for the initial state of the model")
    parser.add_argument("--timeout", type=float, default=900.0, help="wall-clock limit per module in seconds")
    parser.add_argument("--long", action="store_true", help="set RSL_LONG=1 for the long variants that CI leaves out")
    parser.add_argument("--coverage", action="store_true", help="build with line and user coverage into build/coverage, pytest modules still run")
    parser.add_argument("--child", help=argparse.SUPPRESS)
    args = parser.parse_args()

    if args.child:
        child(json.loads(args.child))
        return 0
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

    def run_group(group):
        # Modules that share a model run one after another, once it is built
        first = group[0]
        error = ""
        if first.kind == "cocotb":
            print(f"build  {first.key}  {first.toplevel} {dict(first.parameters)}", flush=True)
            error = build_model(first, args.jobs, args.coverage)
        outcome = []
        for run in group:
            if error:
                outcome.append(Result(run, "build", False, 0.0, error))
            else:
                print(f"run    {run.label:11} {run.module.relative_to(REPO)}", flush=True)
                outcome += run_module(run, args.seed, test_filter, args.coverage)
        return outcome

    with ThreadPoolExecutor(max_workers=args.parallel) as pool:
        outcomes = list(pool.map(run_group, groups.values()))
    results = [result for outcome in outcomes for result in outcome]

    write_junit(results, SIM_ROOT / "results.xml")
    if args.coverage:
        # One list of data files per build, for a report per build. A filtered run adds to the list,
        # so that one module can be run again without the others.
        for build in args.build or BUILDS:
            manifest = SIM_ROOT / f"coverage_files_{build}.txt"
            expected = [str((SIM_ROOT / run.key / run.module.stem / "coverage.dat").relative_to(REPO)) for run in runs if run.kind == "cocotb" and build in run.builds]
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
