#!/usr/bin/env python3
# SymbiYosys proof runner

import argparse
import concurrent.futures
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
ASSERTION = re.compile(r"^\s*kw_fv_assert\s+(\w+)\s*\(", re.M)
COVER = re.compile(r"^\s*kw_fv_cover\s+(\w+)\s*\(", re.M)
HARNESS = re.compile(r"^(kw_fv_\w+\.sv)$", re.M)
FAILURE = re.compile(r"^.*(?:failed assertion|Assert failed in).*$", re.M)
REACHED = re.compile(r"^.*Reached cover statement.*$", re.M)
DONE = re.compile(r"DONE \((\w+), rc=(\d+)\)")
DEFINE = re.compile(r"(?<!\S)-D\s*(\w+)")
ENGINE = re.compile(r"^(?:\w+:\s*)?smtbmc\s+(\w+)", re.M)
SOLVER_TOOL = {"yices": "yices-smt2", "bitwuzla": "bitwuzla", "boolector": "boolector",
               "z3": "z3"}
PRINT_LOCK = threading.Lock()


def say(text):
    with PRINT_LOCK:
        print(text, flush=True)


def option(text, task, key):
    # An option of one task, either "task: key value" or a plain "key value"
    found = re.search(rf"^{task}:\s*{key}\s+(\w+)", text, re.M)
    found = found or re.search(rf"^{key}\s+(\w+)", text, re.M)
    if not found:
        raise ValueError(f"no {key} for task {task}")
    return found.group(1)


def active_source(text, defines, name):
    # Harness text without the `ifdef branches that the proof's defines leave out
    kept = []
    branches = []
    for line in text.splitlines():
        words = line.split()
        directive = words[0] if words else ""
        if directive in ("`ifdef", "`ifndef"):
            branches.append((words[1] in defines) == (directive == "`ifdef"))
        elif directive == "`else" and branches:
            branches[-1] = not branches[-1]
        elif directive == "`endif" and branches:
            branches.pop()
        elif directive in ("`elsif", "`else", "`endif"):
            raise ValueError(f"{name}: {directive} is not handled here")
        elif all(branches):
            kept.append(line)
    if branches:
        raise ValueError(f"{name}: an `ifdef is not closed")
    return "\n".join(kept) + "\n"


def read_tasks(sby):
    # Tasks of one .sby file with their mode, depth and properties
    text = sby.read_text()
    listed = re.search(r"^\[tasks\]\n((?:[^\[\n].*\n|\n)*)", text, re.M)
    names = listed.group(1).split() if listed else [""]
    harness = [name for name in HARNESS.findall(text)
               if ASSERTION.search((HERE / name).read_text())]
    if len(harness) != 1:
        raise ValueError(f"{sby.name}: expected one harness file in [files], found {harness}")
    defines = set(DEFINE.findall(text))
    source = active_source((HERE / harness[0]).read_text(), defines, harness[0])
    tasks = []
    for name in names:
        mode = option(text, name, "mode")
        depth = int(option(text, name, "depth"))
        properties = COVER.findall(source) if mode == "cover" else ASSERTION.findall(source)
        if not properties:
            raise ValueError(f"{sby.name}: {harness[0]} has no properties for mode {mode}")
        tasks.append({"name": sby.stem + (f"_{name}" if name else ""), "sby": sby, "task": name,
                      "mode": mode, "depth": depth, "properties": properties})
    return tasks


def limit_memory(megabytes):
    def apply():
        os.setsid()
        limit = megabytes * 1024 * 1024
        resource.setrlimit(resource.RLIMIT_AS, (limit, limit))
    return apply


def run_task(task, build_dir, timeout, memory):
    say(f"formal: {task['name']} started")
    workdir = build_dir / task["name"]
    log = build_dir / f"{task['name']}.log"
    start = time.time()
    with open(log, "w") as out:
        command = ["sby", "-f", "-d", str(workdir), task["sby"].name]
        if task["task"]:
            command.append(task["task"])
        process = subprocess.Popen(command, cwd=HERE, stdout=out, stderr=subprocess.STDOUT,
                                   preexec_fn=limit_memory(memory))
        try:
            process.wait(timeout=timeout)
            timed_out = False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            timed_out = True
    task["seconds"] = time.time() - start
    task["log"] = log
    task["workdir"] = workdir
    task["timed_out"] = timed_out
    task["text"] = log.read_text(errors="replace")
    return task


def model_properties(task):
    # Assertion and cover names in the model that the solver saw
    model = task["workdir"] / "model" / "design_smt2.smt2"
    if not model.exists():
        return None
    kind = "cover" if task["mode"] == "cover" else "assert"
    return "\n".join(re.findall(rf"yosys-smt2-{kind} .*", model.read_text(errors="replace")))


def mentions(lines, name):
    return re.search(rf"(?<![A-Za-z0-9]){name}(?![A-Za-z0-9])", lines) is not None


def judge(task):
    # One line per property; anything not shown to pass is a failure
    text = task["text"]
    done = DONE.findall(text)
    status = done[-1][0] if done else "ERROR"
    lines = []
    failed = False
    model = model_properties(task)
    failures = "\n".join(FAILURE.findall(text))
    reached = "\n".join(REACHED.findall(text))
    if task["mode"] == "prove":
        passed_how = f"proved by k-induction at depth {task['depth']}"
    elif task["mode"] == "bmc":
        passed_how = f"bounded to depth {task['depth']}"
    else:
        passed_how = f"reached within depth {task['depth']}"
    for name in task["properties"]:
        if model is None or not mentions(model, name):
            verdict = "FAILED (not in the model)"
        elif task["timed_out"]:
            verdict = f"FAILED (time-out after {task['seconds']:.0f} s, undecided)"
        elif task["mode"] == "cover":
            verdict = passed_how if mentions(reached, name) else "FAILED (not reached)"
        elif status == "PASS":
            verdict = passed_how
        elif mentions(failures, name):
            verdict = "FAILED (counterexample)"
        else:
            verdict = f"FAILED (undecided, task ended {status})"
        if verdict.startswith("FAILED"):
            failed = True
        lines.append(f"formal: {task['name']:16s} {name:28s} {verdict}")
    if task["mode"] == "cover" and status != "PASS":
        failed = True
    return lines, failed, status


def main():
    parser = argparse.ArgumentParser(description="Run the SymbiYosys proofs")
    parser.add_argument("--build-dir", type=Path, required=True)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--timeout", type=int, default=480, help="seconds per proof")
    parser.add_argument("--memory", type=int, default=6000, help="MB per proof")
    parser.add_argument("proofs", nargs="*", help="proof names (default: every .sby)")
    args = parser.parse_args()

    files = sorted(HERE.glob("*.sby"))
    if args.proofs:
        files = [HERE / f"{name}.sby" for name in args.proofs]
        missing = [str(f) for f in files if not f.exists()]
        if missing:
            say(f"formal: no such proof: {', '.join(missing)}")
            return 1
    if not files:
        say("formal: no .sby file found")
        return 1
    try:
        tasks = [task for sby in files for task in read_tasks(sby)]
    except (ValueError, AttributeError, FileNotFoundError) as error:
        say(f"formal: FAILED to read the proofs: {error}")
        return 1

    # Check the tools, with the solver of every engine that a proof names
    tools = ["sby", "yosys", "yosys-smtbmc"]
    for sby in files:
        for solver in ENGINE.findall(sby.read_text()):
            tools.append(SOLVER_TOOL.get(solver, solver))
    missing = [tool for tool in dict.fromkeys(tools) if shutil.which(tool) is None]
    if missing:
        say(f"formal: FAILED, not on PATH: {', '.join(missing)}")
        return 1

    # Start the cover runs before the proofs, because they take longest
    order = {"cover": 0, "bmc": 1, "prove": 2}
    tasks.sort(key=lambda task: order.get(task["mode"], 3))

    args.build_dir = args.build_dir.resolve()
    args.build_dir.mkdir(parents=True, exist_ok=True)
    say(f"formal: running {len(tasks)} proofs, {args.jobs} at a time, "
        f"{args.timeout} s and {args.memory} MB each, work folders in {args.build_dir}")
    for task in tasks:
        count = len(task["properties"])
        say(f"formal: {task['name']}: {task['mode']} to depth {task['depth']}, "
            f"{count} {'property' if count == 1 else 'properties'}")

    failed = False
    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_task, task, args.build_dir, args.timeout, args.memory)
                   for task in tasks]
        for future in concurrent.futures.as_completed(futures):
            task = future.result()
            lines, task_failed, status = judge(task)
            say(f"formal: {task['name']} finished {status} in {task['seconds']:.0f} s, "
                f"log in {task['log']}")
            for line in lines:
                say(line)
            failed = failed or task_failed

    say(f"formal: {'FAILED' if failed else 'PASSED'} in {time.time() - start:.0f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
