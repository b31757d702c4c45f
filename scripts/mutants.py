#!/usr/bin/env python3
# Mutant draw and run

import argparse
import concurrent.futures
import os
import random
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

TABLE = Path("dv/mutants/mutants.tsv")
RESULTS = Path("dv/mutants/results.tsv")
# Compile threads of each mutant's build
NPROC = 2
FILE_LIST = Path("rtl/kw_top.f")

# Files of the twelve units; wrappers, the package and the top level are not drawn from
UNIT_FILES = {
    "kw_ingress.sv": "random",
    "kw_msgsplit.sv": "random",
    "kw_extract.sv": "random",
    "kw_extract_table.sv": "random",
    "kw_instcam.sv": "cam_rewrite",
    "kw_state.sv": "same_instrument",
    "kw_feature.sv": "saturation",
    "kw_binner.sv": "random",
    "kw_node.sv": "missing_features",
    "kw_tree.sv": "random",
    "kw_align.sv": "retract",
    "kw_log_fifo.sv": "log",
    "kw_ctx.sv": "swap",
    "kw_ctx_crc.sv": "swap",
    "kw_ctx_check.sv": "swap",
    "kw_csr.sv": "registers",
    "kw_axil_slave.sv": "registers",
}

# Fixed list of operators, as (name, pattern, replacement)
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("ge-to-gt", r">=", ">"),
    ("lt-to-le", r"(?<=\s)<(?=\s)", "<="),
    ("gt-to-ge", r"(?<=\s)>(?=\s)", ">="),
    ("add-to-sub", r"(?<=\s)\+(?=\s)", "-"),
    ("sub-to-add", r"(?<=\s)-(?=\s)", "+"),
    ("band-to-bor", r"(?<=\s)&(?=\s)", "|"),
    ("bor-to-band", r"(?<=\s)\|(?=\s)", "&"),
    ("drop-not", r"!(?!=)", ""),
    ("drop-invert", r"~(?!\^)", ""),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("fill-zero-to-one", r"'0\b", "'1"),
    ("fill-one-to-zero", r"'1\b", "'0"),
]

# A line that names a valid, state, handshake, count or flag signal is control logic
CONTROL = re.compile(
    r"\w*(valid|ready|state|start|finish|first|last|outcome|trigger|accept|swap|enable|pending|busy|"
    r"count|inflight|retire|error|drop|full|empty|hit|stale|arm|scan|fail|active|parity|seen|present|"
    r"missing|flip|drain|write|read|response)\w*",
    re.IGNORECASE,
)
# A line that only loads a constant is a reset or default value, which the next write hides
CONSTANT = re.compile(r"^\s*[\w\.\[\]:+\-\s]*<?=\s*('[01]|\d*'[bdh][0-9a-fA-F_]+|\d+);\s*$")
SKIP = re.compile(
    r"^\s*(//|import|`|localparam|parameter|typedef|input|output|module|endmodule|function|"
    r"endfunction|task|endtask|for\s*\(|genvar|\$|initial|logic|wire|reg|bit|int|integer|"
    r"automatic\s|\w+_t\s+\w)"
)
RESET = re.compile(r"if\s*\(\s*!\s*rst_n\s*\)")


def say(text):
    print(text, flush=True)


def unit_files():
    names = [Path(line.strip()) for line in FILE_LIST.read_text().splitlines()
             if line.strip() and not line.strip().startswith(("+", "#"))]
    return [path for path in names if path.name in UNIT_FILES]


def candidates(path):
    """Lines of a unit's logic, before its assertions, with every operator that applies."""
    lines = path.read_text().splitlines()
    found = []
    reset_indent = None
    for number, text in enumerate(lines, 1):
        if re.search(r"assert\s+property|//\s*Assertions", text):
            break
        code = text.split("//", 1)[0]
        indent = len(code) - len(code.lstrip())

        # Skip reset branches up to their closing end, whose faults stop every test at once
        if reset_indent is not None:
            if indent <= reset_indent and re.match(r"\s*end\b", code):
                reset_indent = None
            continue
        if RESET.search(code):
            reset_indent = indent if code.rstrip().endswith("begin") else None
            continue
        if not code.strip() or SKIP.match(code) or CONSTANT.match(code) or "rst_n" in code:
            continue
        sites = [(name, match.start(), match.end(), new)
                 for name, pattern, new in OPERATORS
                 for match in re.finditer(pattern, code)]
        if sites:
            found.append((number, text, sites))
    return found


def shuffled(items, seed):
    # Draw with shuf, fed a fixed random source so that the draw can be repeated
    source = Path("/tmp") / f"kw_mutants_seed_{seed}"
    source.write_bytes(random.Random(seed).randbytes(1 << 16))
    text = "\n".join(str(i) for i in range(len(items))) + "\n"
    order = subprocess.run(["shuf", f"--random-source={source}"], input=text, capture_output=True,
                           text=True, check=True).stdout.split()
    return [items[int(i)] for i in order]


def read_table():
    rows = []
    if TABLE.exists():
        for line in TABLE.read_text().splitlines():
            if line.startswith("#") or not line.strip():
                continue
            fields = line.split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(["id", "file", "line", "kind", "operator", "test", "old", "new"], fields)))
    return rows


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    header = [
        "# Kawau-GBDT mutants: deliberate test bugs, one line each, applied only to a copy of the RTL.",
        "# Written by scripts/mutants.py draw; a row leaves only if it does not build or its line is gone.",
    ]
    # Keep the notes of proved and waived survivors
    if TABLE.exists():
        header += [line for line in TABLE.read_text().splitlines()
                   if re.match(r"#\s*(equivalent|waived)\s+\d+:", line)]
    header.append("\t".join(["id", "file", "line", "kind", "operator", "test", "old", "new"]))
    body = ["\t".join(row[key] for key in ["id", "file", "line", "kind", "operator", "test", "old", "new"])
            for row in rows]
    TABLE.write_text("\n".join(header + body) + "\n")


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    control, datapath = [], []
    for path in unit_files():
        for number, text, sites in candidates(path):
            if (str(path), text.strip()) in taken:
                continue
            (control if CONTROL.search(text.split("//", 1)[0]) else datapath).append((path, number, text, sites))
    say(f"draw: {len(control)} control and {len(datapath)} datapath lines in {len(unit_files())} files")
    picker = random.Random(args.seed)
    half = args.count // 2
    chosen = [("control", item) for item in shuffled(control, args.seed)[:args.count - half]]
    chosen += [("datapath", item) for item in shuffled(datapath, args.seed + 1)[:half]]
    first = 1 + max((int(row["id"]) for row in rows), default=0)
    for offset, (kind, (path, number, text, sites)) in enumerate(chosen):
        name, start, end, new = picker.choice(sites)
        mutated = text[:start] + new + text[end:]
        rows.append({"id": str(first + offset), "file": str(path), "line": str(number), "kind": kind,
                     "operator": name, "test": UNIT_FILES[path.name], "old": text.strip(),
                     "new": mutated.strip()})
    write_table(rows)
    say(f"draw: {len(chosen)} rows added to {TABLE}, {len(rows)} in all")
    return 0


def copy_sources(tree, fresh=True):
    # Keep an earlier base build, whose sources keep their times and so are not rebuilt unless changed
    if fresh:
        shutil.rmtree(tree, ignore_errors=True)
    tree.mkdir(parents=True, exist_ok=True)
    for item in ("rtl", "dv", "sw", "scripts", "Makefile"):
        source = Path(item)
        if source.is_dir():
            shutil.rmtree(tree / item, ignore_errors=True)
            shutil.copytree(source, tree / item, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy2(source, tree / item)


def apply(row, tree):
    """Copy the sources to tree with the row's fault; False when its line is gone."""
    copy_sources(tree)
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        matches = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
        if len(matches) != 1:
            return False
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def first_seed(test):
    for line in Path("dv/tests/tests.txt").read_text().splitlines():
        fields = line.split("#", 1)[0].split()
        if fields and fields[0] == test:
            return fields[1]
    return "1"


def build_env(root):
    # Share one compiler cache between the copies, so that a mutant recompiles only the C++
    # files that its line changes. BASEDIR and NOHASHDIR make the copies' paths match. The
    # builds keep Verilator from concatenating its output files, because the groups depend on
    # the thread count and one changed member would miss the cache for the whole group.
    return dict(os.environ, MAKEFLAGS="", OBJCACHE="ccache", CCACHE_DIR=str(root / "ccache"),
                CCACHE_BASEDIR=str(root), CCACHE_NOHASHDIR="1", CCACHE_MAXSIZE="20G")


def run_test(tree, test, build, timeout, env, threads=NPROC):
    """Build the copy in tree and run one test; return (verdict, detail, build s, test s)."""
    seed = first_seed(test)
    command = ["make", "--no-print-directory", "-C", str(tree), "test", f"TEST={test}", f"SEED={seed}",
               f"SIM_BUILD={build}", "BUILD_DIR=build", f"NPROC={threads}", "SIM_OPT=-O0", "SIM_FLAGS=--output-groups 0"]
    log_path = tree / f"mutant_{test}.log"
    start = time.monotonic()
    with open(log_path, "w") as log:
        try:
            subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, timeout=timeout,
                           env=dict(env, TEST_TIMEOUT=str(timeout)))
        except subprocess.TimeoutExpired:
            return "timed out", f"make ran past {timeout} s", time.monotonic() - start, 0.0
    elapsed = time.monotonic() - start
    text = log_path.read_text(errors="replace")
    built = re.search(r"^sim: built in (\d+) s", text, re.M)
    build_seconds = float(built.group(1)) if built else elapsed
    binary = tree / "build" / f"sim_{build}" / "Vtb_top"
    if "did not build" in text or "build FAILED" in text or not binary.exists():
        return "no build", "", elapsed, 0.0
    test_seconds = max(0.0, elapsed - build_seconds)
    sim = tree / "build" / "tests" / f"{test}_{seed}" / "sim.log"
    gen = tree / "build" / "tests" / f"{test}_{seed}" / "gen.log"
    if not sim.exists():
        detail = gen.read_text(errors="replace").strip().splitlines()[-1:] if gen.exists() else []
        return "no run", "no simulation log " + " ".join(detail)[:120], build_seconds, test_seconds
    sim_text = sim.read_text(errors="replace")
    if "run_tests: timed out" in sim_text:
        return "timed out", f"simulation ran past {timeout} s", build_seconds, test_seconds
    if re.search(rf"^\s*TEST PASSED {re.escape(test)}\s*$", sim_text, re.M) and \
            re.search(r"^1 passed, 0 failed", text, re.M):
        return "survived", "", build_seconds, test_seconds

    # Count a failure only when the testbench or an assertion reported it; a crash is no kill
    failed = re.search(r"^\s*TEST FAILED .*$", sim_text, re.M) or \
        re.search(r"^%(Error|Fatal): .*(Assertion failed|\$fatal|\$stop).*$", sim_text, re.M) or \
        re.search(r"^%Error: .*\.sv:\d+: .*$", sim_text, re.M)
    if failed and re.search(r"^0 passed, 1 failed", text, re.M):
        return "killed", failed.group(0).strip()[:140], build_seconds, test_seconds
    last = sim_text.strip().splitlines()[-1:] if sim_text.strip() else ["empty log"]
    return "unparsed", ("no verdict from the testbench: " + last[0])[:140], build_seconds, test_seconds


def run_one(row, root, build, timeout, env):
    tree = root / f"m{row['id']}"
    if not apply(row, tree):
        return row, "line gone", "", 0.0, 0.0
    verdict, detail, build_seconds, test_seconds = run_test(tree, row["test"], build, timeout, env)
    return row, verdict, detail, build_seconds, test_seconds


def notes(kind):
    found = {}
    for line in TABLE.read_text().splitlines():
        match = re.match(rf"#\s*{kind}\s+(\d+):\s*(\S.*)", line)
        if match:
            found[match.group(1)] = match.group(2)
    return found


def equivalent(row, root):
    """Run the row's eqy proof, if the table notes one; True when it passes."""
    proof = TABLE.parent / f"m{row['id']}.eqy"
    if not proof.exists():
        return False
    work = root / f"eqy_m{row['id']}"
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    shutil.copy2(proof, work)
    result = subprocess.run(["eqy", "-f", proof.name], cwd=work, capture_output=True, text=True, timeout=600)
    return result.returncode == 0 and "DONE (PASS" in result.stdout


def write_results(results):
    # Keep earlier results of rows that this run did not select
    kept = {}
    if RESULTS.exists():
        for line in RESULTS.read_text().splitlines():
            fields = line.split("\t")
            if line.startswith("#") or fields[0] == "id":
                continue
            kept[fields[0]] = line
    for row, verdict, detail, build_seconds, test_seconds in results:
        kept[row["id"]] = "\t".join([row["id"], row["test"], verdict, f"{build_seconds:.0f}",
                                     f"{test_seconds:.0f}", detail.replace("\t", " ")])
    header = [
        "# Results of scripts/mutants.py run on the rows of mutants.tsv (deliberate test bugs),",
        "# with build and test times in seconds.",
        "\t".join(["id", "test", "verdict", "build_s", "test_s", "detail"]),
    ]
    body = [kept[key] for key in sorted(kept, key=int)]
    RESULTS.write_text("\n".join(header + body) + "\n")


def run(args):
    rows = read_table()
    if not rows:
        say(f"mutants: FAILED, {TABLE} has no rows")
        return 1
    if not shutil.which("ccache"):
        say("mutants: FAILED, ccache is not on PATH (apt-get install ccache)")
        return 1
    waivers = notes("waived")
    proofs = notes("equivalent")
    if len(waivers) > 2:
        say(f"mutants: FAILED, {len(waivers)} waivers in {TABLE}, at most two are allowed")
        return 1
    if args.ids:
        wanted = {str(i) for i in args.ids}
        rows = [row for row in rows if row["id"] in wanted]
    root = Path(args.build_dir).resolve()
    root.mkdir(parents=True, exist_ok=True)
    env = build_env(root)
    start = time.monotonic()

    # Build the unmodified copy first, which fills the compiler cache, and check that every test
    # of the selected rows passes on it; a kill means nothing otherwise
    tests = sorted({row["test"] for row in rows})
    base = root / "base"
    copy_sources(base, fresh=False)
    say(f"mutants: building the unmodified sources at {args.build} in {base}")
    verdict, detail, build_seconds, test_seconds = run_test(base, tests[0], args.build, args.timeout, env,
                                                            NPROC * args.jobs)
    say(f"mutants: base built in {build_seconds:.0f} s, {tests[0]} {verdict} in {test_seconds:.0f} s")
    base_verdicts = [(tests[0], verdict, detail)]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_test, base, test, args.build, args.timeout, env): test for test in tests[1:]}
        for future in concurrent.futures.as_completed(futures):
            verdict, detail, _, test_seconds = future.result()
            base_verdicts.append((futures[future], verdict, detail))
            say(f"mutants: base {futures[future]} {verdict} in {test_seconds:.0f} s {detail}")
    broken = [test for test, verdict, _ in base_verdicts if verdict != "survived"]
    if broken:
        say("mutants: FAILED, these tests do not pass on the unmodified sources: " + ", ".join(broken))
        return 1

    say(f"mutants: running {len(rows)} mutants at {args.build}, {args.jobs} at a time, in {root}")
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, row, root, args.build, args.timeout, env) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, verdict, detail, build_seconds, test_seconds = future.result()
            if verdict == "survived" and row["id"] in proofs:
                proved = equivalent(row, root)
                verdict = "equivalent" if proved else "survived"
                detail = f"eqy {'proved' if proved else 'did not prove'} m{row['id']}.eqy"
            result = (row, verdict, detail, build_seconds, test_seconds)
            results.append(result)
            say(f"[{len(results)}/{len(rows)}] {verdict} mutant {row['id']} ({row['file']}:{row['line']} "
                f"{row['operator']}, test {row['test']}, build {build_seconds:.0f} s, test {test_seconds:.0f} s) "
                f"{detail}")
    write_results(results)
    counts = {}
    for _, verdict, *_ in results:
        counts[verdict] = counts.get(verdict, 0) + 1
    say("mutants: " + ", ".join(f"{n} {v}" for v, n in sorted(counts.items())) +
        f" in {time.monotonic() - start:.0f} s, results in {RESULTS}")
    waived = [row["id"] for row, verdict, *_ in results if verdict == "survived" and row["id"] in waivers]
    for identifier in waived:
        say(f"mutants: survivor {identifier} waived: {waivers[identifier]}")
    bad = [row["id"] for row, verdict, *_ in results
           if verdict not in ("killed", "equivalent") and row["id"] not in waived]
    if bad:
        say("mutants: FAILED, not killed: " + ", ".join(bad))
        return 1
    say("mutants: PASSED")
    return 0


def prove(args):
    """Run the eqy proofs of the survivors in the results file and record them."""
    rows = {row["id"]: row for row in read_table()}
    proofs = notes("equivalent")
    root = Path(args.build_dir).resolve()
    lines = RESULTS.read_text().splitlines() if RESULTS.exists() else []
    updated = []
    status = 0
    for line in lines:
        fields = line.split("\t")
        if not line.startswith("#") and fields[0] in proofs and fields[2] in ("survived", "equivalent"):
            proved = equivalent(rows[fields[0]], root)
            fields[2] = "equivalent" if proved else "survived"
            fields[5] = f"eqy {'proved' if proved else 'did not prove'} m{fields[0]}.eqy"
            say(f"prove: mutant {fields[0]} {fields[5]}")
            status |= 0 if proved else 1
        updated.append("\t".join(fields))
    RESULTS.write_text("\n".join(updated) + "\n")
    return status


def main():
    parser = argparse.ArgumentParser(description="Draw and run the RTL mutants.")
    sub = parser.add_subparsers(dest="command", required=True)
    drawing = sub.add_parser("draw", help="add rows to the table")
    drawing.add_argument("--count", type=int, default=30)
    drawing.add_argument("--seed", type=int, default=1)
    running = sub.add_parser("run", help="apply each row to a copy and run its test")
    running.add_argument("--build-dir", default="build/mutants")
    running.add_argument("--build", default="KW_CFG_SMALL")
    running.add_argument("--jobs", type=int, default=2)
    running.add_argument("--timeout", type=int, default=1800, help="wall-clock limit of one build and test")
    running.add_argument("ids", nargs="*", type=int)
    proving = sub.add_parser("prove", help="run the eqy proofs of survivors in the results file")
    proving.add_argument("--build-dir", default="build/mutants")
    args = parser.parse_args()
    return {"draw": draw, "run": run, "prove": prove}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
