#!/usr/bin/env python3
# Unit and top-level test runner

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time
from pathlib import Path

TEST_LIST = Path("dv/tests/tests.txt")
GENERATOR = Path("dv/gen/kw_gen.py")
UNIT_ROOT = Path("dv/unit")
UNIT_PASS = re.compile(r"^\s*PASS(\s|:|$)")


def say(text):
    print(text, flush=True)


def read_test_list(test_list):
    tests = []
    for number, line in enumerate(test_list.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        if len(fields) < 3 or not fields[1].isdigit() or fields[2] not in ("0", "1"):
            raise ValueError(f"{test_list}:{number}: expected '<name> <seed> <0|1> [plusargs]'")
        tests.append(
            {
                "kind": "top",
                "name": fields[0],
                "seed": int(fields[1]),
                "known_issue": fields[2] == "1",
                "plusargs": fields[3:],
            }
        )
    return tests


def unit_tests():
    # A file named known_issue beside tb.f marks a unit testbench that is expected to fail
    return [
        {
            "kind": "unit",
            "name": path.parent.name,
            "seed": 1,
            "known_issue": (path.parent / "known_issue").exists(),
            "plusargs": [],
        }
        for path in sorted(UNIT_ROOT.glob("*/tb.f"))
    ]


def make(target, build_dir):
    command = ["make", "--no-print-directory", f"BUILD_DIR={build_dir}", target]
    return subprocess.run(command).returncode == 0


def run_logged(command, log, timeout):
    """Run a command into a log file; return (exit code, log text)."""
    with open(log, "w") as stream:
        try:
            code = subprocess.run(
                command, stdout=stream, stderr=subprocess.STDOUT, timeout=timeout
            ).returncode
        except subprocess.TimeoutExpired:
            stream.write(f"\nrun_tests: timed out after {timeout} s\n")
            code = "timeout"
    return code, Path(log).read_text(errors="replace")


def last_failure(text):
    for line in reversed(text.splitlines()):
        if re.search(r"TEST FAILED|%Error|%Fatal|Assertion|timed out|Traceback|Error", line):
            return line.strip()[:160]
    return ""


def run_top(test, build_dir, timeout, sim_bin):
    name, seed = test["name"], test["seed"]
    out = build_dir / test["folder"] / f"{name}_{seed}"
    out.mkdir(parents=True, exist_ok=True)

    # Generate the feed and the frames
    code, text = run_logged(
        [sys.executable, str(GENERATOR), "--test", name, "--seed", str(seed), "--out", str(out),
         *test["plusargs"]],
        out / "gen.log",
        timeout,
    )
    if code != 0:
        return False, f"generator exit {code}: {last_failure(text)}"

    # Simulate
    command = [
        str(sim_bin),
        f"+TEST={name}",
        f"+SEED={seed}",
        f"+FEED={out / 'feed.txt'}",
        f"+FRAMES={out / 'frames.txt'}",
        "+verilator+rand+reset+2",
        f"+verilator+seed+{seed}",
        *test["plusargs"],
    ]
    (out / "command.txt").write_text(" ".join(command) + "\n")
    code, text = run_logged(command, out / "sim.log", timeout)
    passed = code == 0 and re.search(rf"^\s*TEST PASSED {re.escape(name)}\s*$", text, re.M)
    if passed:
        return True, ""
    return False, f"exit {code}: {last_failure(text)}"


def run_unit(test, build_dir, timeout):
    name = test["name"]
    out = build_dir / "unit" / name
    command = [
        str(out / f"Vtb_{name}"),
        "+verilator+rand+reset+2",
        f"+verilator+seed+{test['seed']}",
        *test["plusargs"],
    ]
    code, text = run_logged(command, out / "sim.log", timeout)
    if code == 0 and any(UNIT_PASS.match(line) for line in text.splitlines()):
        return True, ""
    return False, f"exit {code}: {last_failure(text)}"


def main():
    parser = argparse.ArgumentParser(description="Run the unit and top-level tests.")
    parser.add_argument("--build-dir", default="build")
    parser.add_argument("--sim-bin", help="top-level testbench binary (default BUILD_DIR/sim/Vtb_top)")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--test", help="top-level test name or unit testbench folder")
    parser.add_argument("--seed", type=int)
    parser.add_argument("--list", type=Path, default=TEST_LIST,
                        help="test list; a list other than the default runs no unit testbench")
    parser.add_argument("--report", action="store_true",
                        help="print each test's measured figures from its log at the end")
    parser.add_argument("--timeout", type=int, default=int(os.environ.get("TEST_TIMEOUT", "900")))
    args = parser.parse_args()
    build_dir = Path(args.build_dir)
    sim_bin = Path(args.sim_bin) if args.sim_bin else build_dir / "sim" / "Vtb_top"

    # Refuse to run without the verification files
    missing = [str(path) for path in (args.list, GENERATOR, Path("dv/tb/tb.f")) if not path.exists()]
    if missing:
        say(f"test: FAILED, missing {', '.join(missing)}; the tests cannot run")
        return 1
    try:
        top = read_test_list(args.list)
    except ValueError as error:
        say(f"test: FAILED, {error}")
        return 1
    units = unit_tests() if args.list == TEST_LIST else []
    # Runs of another list keep their outputs apart, named after the list
    folder = "tests" if args.list == TEST_LIST else args.list.stem
    for test in top:
        test["folder"] = folder

    # Select the tests
    if args.test:
        chosen = [t for t in top + units if t["name"] == args.test]
        if args.seed is not None:
            seeded = [t for t in chosen if t["seed"] == args.seed]
            if not seeded and chosen:
                seeded = [dict(chosen[0], seed=args.seed)]
            elif not seeded:
                seeded = [
                    {"kind": "top", "name": args.test, "seed": args.seed, "known_issue": False, "folder": folder,
                     "plusargs": []}
                ]
            chosen = seeded
        if not chosen:
            say(f"test: FAILED, {args.test} is neither in {args.list} nor a folder of {UNIT_ROOT}")
            return 1
    else:
        # A unit testbench marked as a known issue is only built when named, because its build
        # alone outlasts the rest of the suite; it is still reported among the known issues.
        chosen = [t for t in units if not t["known_issue"]] + top
        for test in units:
            if test["known_issue"]:
                say(f"test: {label(test)} is a known issue and is run only by name")
    if not chosen:
        say(f"test: FAILED, {args.list} lists no test")
        return 1

    # Build the testbenches side by side, because Verilator converts on one thread
    results = {}
    runnable = []
    targets = []
    if any(t["kind"] == "top" for t in chosen):
        targets.append("sim")
    targets += [f"unit-{t['name']}" for t in chosen if t["kind"] == "unit"]
    say(f"test: building {', '.join(targets)}")
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(targets))) as pool:
        built = dict(zip(targets, pool.map(lambda target: make(target, build_dir), targets)))
    for test in chosen:
        target = "sim" if test["kind"] == "top" else f"unit-{test['name']}"
        if built[target]:
            runnable.append(test)
        else:
            what = "top-level testbench" if test["kind"] == "top" else f"tb_{test['name']}"
            results[id(test)] = (False, f"{what} did not build", 0.0)

    # Run them in parallel
    total = len(chosen)
    done = 0
    for test in chosen:
        if id(test) in results:
            done += 1
            say(f"[{done}/{total}] FAIL {label(test)}: {results[id(test)][1]}")

    def run(test):
        start = time.monotonic()
        try:
            if test["kind"] == "top":
                passed, reason = run_top(test, build_dir, args.timeout, sim_bin)
            else:
                passed, reason = run_unit(test, build_dir, args.timeout)
        except OSError as error:
            passed, reason = False, str(error)
        return test, passed, reason, time.monotonic() - start

    say(f"test: running {len(runnable)} tests, {args.jobs} at a time")
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run, test) for test in runnable]
        for future in concurrent.futures.as_completed(futures):
            test, passed, reason, seconds = future.result()
            done += 1
            results[id(test)] = (passed, reason, seconds)
            verdict = "PASS" if passed else ("KNOWN" if test["known_issue"] else "FAIL")
            detail = f": {reason}" if reason else ""
            say(f"[{done}/{total}] {verdict} {label(test)} ({seconds:.1f} s){detail}")

    # Summarize
    passed = [t for t in chosen if results[id(t)][0]]
    failed = [t for t in chosen if not results[id(t)][0] and not t["known_issue"]]
    known = [t for t in chosen if not results[id(t)][0] and t["known_issue"]]
    if not args.test:
        known += [t for t in units if t["known_issue"]]
    cleared = [t for t in passed if t["known_issue"]]
    lines = []
    if failed:
        lines.append("failed: " + ", ".join(label(t) for t in failed))
    known_names = " (" + ", ".join(label(t) for t in known) + ")" if known else ""
    lines.append(f"known issues: {len(known)}{known_names}")
    if cleared:
        lines.append("known issues now passing: " + ", ".join(label(t) for t in cleared))
    lines.append(f"{len(passed)} passed, {len(failed)} failed")
    (build_dir / folder).mkdir(parents=True, exist_ok=True)
    (build_dir / folder / "summary.txt").write_text("\n".join(lines) + "\n")
    for line in lines:
        say(line)
    if args.report and not report(chosen, build_dir, results):
        say("report: FAILED, a figure is missing from a log")
        return 1
    return 1 if failed else 0


# Figures of a checked run, one subject per line of the simulation log
FIGURES = [
    ("sent", re.compile(r"^\[tb\] [^:]+: sent \d+ frames")),
    ("checked", re.compile(r"^\[tb\] [^:]+: \d+ messages, \d+ records checked")),
    ("records", re.compile(r"^\[tb\] [^:]+: records: ")),
    ("drops", re.compile(r"^\[tb\] [^:]+: without a record: ")),
    ("contexts", re.compile(r"^\[tb\] [^:]+: records by context: ")),
    ("swaps", re.compile(r"^\[tb\] [^:]+: swaps: ")),
    ("latency", re.compile(r"^\[tb\] [^:]+: latency L")),
]

# Further figures that one test's log must give
TEST_FIGURES = {
    "ab_rate": [
        ("delayed", re.compile(r"^\[tb\] [^:]+: delayed frames \d+, longest wait \d+ cycles")),
    ],
}


def report(chosen, build_dir, results):
    """Print the last line of each figure that a top-level test's log gives; False if one is missing."""
    complete = True
    for test in chosen:
        if test["kind"] != "top":
            continue
        verdict = "PASS" if results[id(test)][0] else "FAIL"
        say(f"{' '.join([label(test), *test['plusargs']])}: {verdict} in {results[id(test)][2]:.0f} s")
        log = build_dir / test["folder"] / f"{test['name']}_{test['seed']}" / "sim.log"
        text = log.read_text(errors="replace").splitlines() if log.exists() else []
        for subject, pattern in FIGURES + TEST_FIGURES.get(test["name"], []):
            lines = [line for line in text if pattern.match(line)]
            if lines:
                say(f"  {lines[-1]}")
            else:
                say(f"  no {subject} figure in {log}")
                complete = False
    return complete


def label(test):
    if test["kind"] == "unit":
        return f"unit {test['name']}"
    return f"{test['name']} seed {test['seed']}"


if __name__ == "__main__":
    sys.exit(main())
