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
        "\t".join(["id", "file", "line", "kind", "operator", "test", "old", "new"]),
    ]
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


def apply(row, tree):
    """Copy the sources to tree with the row's fault; False when its line is gone."""
    for item in ("rtl", "dv", "sw", "scripts", "Makefile"):
        source = Path(item)
        target = tree / item
        if source.is_dir():
            shutil.copytree(source, target, dirs_exist_ok=True)
        else:
            shutil.copy2(source, target)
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


def run_one(row, root, build, timeout):
    tree = root / f"m{row['id']}"
    shutil.rmtree(tree, ignore_errors=True)
    tree.mkdir(parents=True)
    if not apply(row, tree):
        return row, "line gone", ""
    command = ["make", "--no-print-directory", "-C", str(tree), "test", f"TEST={row['test']}",
               f"SIM_BUILD={build}", "BUILD_DIR=build", "NPROC=2", "SIM_OPT=-O0"]
    with open(tree / "mutant.log", "w") as log:
        try:
            subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, timeout=timeout,
                           env=dict(os.environ, MAKEFLAGS=""))
        except subprocess.TimeoutExpired:
            return row, "timed out", "wall-clock time-out, not a kill"
    text = (tree / "mutant.log").read_text(errors="replace")
    if "did not build" in text or "build FAILED" in text:
        return row, "no build", ""
    if re.search(r"^1 passed, 0 failed", text, re.M):
        return row, "survived", ""
    if re.search(r"^0 passed, 1 failed", text, re.M):
        detail = next((line.strip() for line in reversed(text.splitlines()) if "FAIL " in line), "")
        return row, "killed", detail[:140]
    return row, "unparsed", "the test runner printed no verdict"


def run(args):
    rows = read_table()
    if not rows:
        say(f"mutants: FAILED, {TABLE} has no rows")
        return 1
    if args.ids:
        wanted = {str(i) for i in args.ids}
        rows = [row for row in rows if row["id"] in wanted]
    root = Path(args.build_dir).resolve()
    root.mkdir(parents=True, exist_ok=True)
    say(f"mutants: running {len(rows)} mutants at {args.build}, {args.jobs} at a time, in {root}")
    start = time.monotonic()
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, row, root, args.build, args.timeout) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, verdict, detail = future.result()
            results.append((row, verdict))
            say(f"[{len(results)}/{len(rows)}] {verdict} mutant {row['id']} ({row['file']}:{row['line']} "
                f"{row['operator']}, test {row['test']}) {detail}")
    counts = {}
    for _, verdict in results:
        counts[verdict] = counts.get(verdict, 0) + 1
    say("mutants: " + ", ".join(f"{n} {v}" for v, n in sorted(counts.items())) +
        f" in {time.monotonic() - start:.0f} s")
    waived = set(args.waive or [])
    bad = [row for row, verdict in results if verdict != "killed" and row["id"] not in waived]
    if bad:
        say("mutants: FAILED, not killed: " + ", ".join(row["id"] for row in bad))
        return 1
    return 0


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
    running.add_argument("--timeout", type=int, default=3600)
    running.add_argument("--waive", nargs="*", help="ids of survivors waived in the table")
    running.add_argument("ids", nargs="*", type=int)
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
