#!/usr/bin/env python3
"""Runs one top-level test on the synthesized small netlist in Icarus Verilog."""

import argparse
import os
import sys
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv"))

from run import module_settings  # noqa: E402

CELL_LIBRARIES = ("SEQ_RVT_TT_220101", "SIMPLE_RVT_TT_201020", "AO_RVT_TT_201020", "OA_RVT_TT_201020", "INVBUF_RVT_TT_201020")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", default=REPO / "build" / "synth" / "small" / "netlist.v", type=Path)
    parser.add_argument("--module", default="test_datapath")
    parser.add_argument("--test", default="test_ramp")
    parser.add_argument("--seed", default=1, type=int)
    args = parser.parse_args()

    from cocotb_tools.runner import get_runner

    module = REPO / "dv" / "tests" / f"{args.module}.py"
    if not module.is_file():
        print(f"gate top: no test module {module}")
        return 1
    settings, _ = module_settings(module)
    toplevel = settings.get("TOPLEVEL", "rsl_top")
    testbench = [REPO / path for path in settings.get("EXTRA_SOURCES", [])]

    cell_dir = Path(os.environ.get("FLOW_HOME", "")) / "platforms" / "asap7" / "verilog" / "stdcell"
    cells = [cell_dir / f"asap7sc7p5t_{name}.v" for name in CELL_LIBRARIES]
    sources = [args.netlist] + testbench + [REPO / "dv" / "gate" / "rsl_gate_progress.sv"] + cells
    missing = [str(path) for path in sources if not path.is_file()]
    if missing:
        print(f"gate top: missing {', '.join(missing)}")
        return 1

    build_dir = REPO / "build" / "gate" / "icarus" / toplevel
    test_dir = build_dir / args.module
    test_dir.mkdir(parents=True, exist_ok=True)
    results = test_dir / "results.xml"
    results.unlink(missing_ok=True)

    runner = get_runner("icarus")
    runner.build(
        sources=sources,
        hdl_toplevel=toplevel,
        defines={"RSL_NETLIST": 1},
        build_args=["-s", "rsl_gate_progress"],
        timescale=("1ps", "1ps"),
        build_dir=build_dir,
        log_file=build_dir / "build.log",
    )

    search = [str(REPO / "dv" / "tests"), str(REPO / "dv"), str(REPO)]
    os.environ["PYTHONPATH"] = os.pathsep.join(search)
    sys.path[:0] = search
    start = time.monotonic()
    runner.test(
        test_module=args.module,
        hdl_toplevel=toplevel,
        hdl_toplevel_lang="verilog",
        build_dir=build_dir,
        test_dir=test_dir,
        results_xml=results,
        seed=args.seed,
        test_filter=args.test,
        extra_env={"RSL_BUILD": "small"},
    )
    print(f"gate top: {args.module}.{args.test} on {toplevel}, {time.monotonic() - start:.0f} s of wall time")

    if not results.is_file():
        print(f"gate top: no results from {args.module}")
        return 1
    cases = list(ElementTree.parse(results).getroot().iter("testcase"))
    failed = [case.get("name") for case in cases if case.find("failure") is not None or case.find("error") is not None]
    passed = [case.get("name") for case in cases if case.get("name") not in failed and case.find("skipped") is None]
    print(f"gate top: {len(passed)} passed, {len(failed)} failed {' '.join(failed)}")
    return 0 if passed and not failed else 1


if __name__ == "__main__":
    sys.exit(main())
