#!/usr/bin/env python3
# Mutant draw and run

import argparse
import concurrent.futures
import os
import random
import re
import resource
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

TABLE = Path("dv/mutants/mutants.tsv")
RESULTS = Path("dv/mutants/results.tsv")
GUARDED_RESULTS = Path("dv/mutants/results_guarded.tsv")
# Compile threads of each mutant's build
NPROC = 2
FILE_LIST = Path("rtl/kw_top.f")

# Files of the thirteen units; wrappers, the package and the top level are not drawn from
UNIT_FILES = {
    "kw_ingress.sv": "random",
    "kw_arbiter.sv": "ab_loss",
    "kw_arbiter_line.sv": "ab_loss",
    "kw_arbiter_sequence.sv": "ab_channels",
    "kw_arbiter_window.sv": "ab_channels",
    "kw_msgsplit.sv": "random",
    "kw_extract.sv": "random",
    "kw_extract_table.sv": "random",
    "kw_instcam.sv": "cam_rewrite",
    "kw_state.sv": "same_instrument",
    "kw_state_pending.sv": "fcs_state",
    "kw_feature.sv": "saturation",
    "kw_feature_lane.sv": "saturation",
    "kw_binner.sv": "random",
    "kw_binner_group.sv": "random",
    "kw_node.sv": "missing_features",
    "kw_node_tree.sv": "missing_features",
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
                   if re.match(r"#\s*(equivalent|waived|removed)\s+\d+:", line)]
    header.append("\t".join(["id", "file", "line", "kind", "operator", "test", "old", "new"]))
    body = ["\t".join(row[key] for key in ["id", "file", "line", "kind", "operator", "test", "old", "new"])
            for row in rows]
    TABLE.write_text("\n".join(header + body) + "\n")


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    files = unit_files()
    if args.files:
        unknown = sorted(set(args.files) - {path.name for path in files})
        if unknown:
            say(f"draw: FAILED, not unit files of {FILE_LIST}: {', '.join(unknown)}")
            return 1
        files = [path for path in files if path.name in args.files]
    control, datapath = [], []
    for path in files:
        for number, text, sites in candidates(path):
            if (str(path), text.strip()) in taken:
                continue
            (control if CONTROL.search(text.split("//", 1)[0]) else datapath).append((path, number, text, sites))
    say(f"draw: {len(control)} control and {len(datapath)} datapath lines in {len(files)} files")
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


class RowError(Exception):
    pass


def locate(row, lines):
    """Index of the row's line, found by its old text with the line number as a hint."""
    hint = int(row["line"]) - 1
    if 0 <= hint < len(lines) and lines[hint].strip() == row["old"]:
        return hint
    matches = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
    if len(matches) == 1:
        return matches[0]
    where = "is no longer" if not matches else f"appears {len(matches)} times, none at line {hint + 1},"
    raise RowError(f"row {row['id']}: its old text {where} in {row['file']}: {row['old']}")


def apply(row, tree):
    """Copy the sources to tree with the row's fault."""
    copy_sources(tree)
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = locate(row, lines)
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))


# Guarded copy, in which the plusarg +MUTANT=<id> selects one row and 0 selects none
SELECT = "kw_mutant_pkg::active"
SELECT_PACKAGE = """// Mutant select of the guarded copy, written by scripts/mutants.py
package kw_mutant_pkg;
  function automatic int unsigned plusarg();
    int unsigned value = 0;
    void'($value$plusargs("MUTANT=%d", value));
    return value;
  endfunction
  int unsigned active = plusarg();
endpackage
"""
# A line that ends or starts with one of these continues a statement
OPEN_END = re.compile(r"(&&|\|\||[-&|^+*/%?,(\[{=<>!~])$")
OPEN_START = re.compile(r"^(&&|\|\||==|!=|[-&|^+*/%?:)\]}<>])")
CONDITION = re.compile(r"((?:end\s+)?(?:else\s+)?if\s*)\(")
TARGET = re.compile(r"(assign\s+)?(?!(if|for|else|end|case|return|begin)\b)[A-Za-z_][\w.\[\]():'+\-*\s]*<?=")
BLOCK_WORDS = re.compile(r"\b(begin|end|function|endfunction|task|endtask|always\w*|initial|final|module)\b")


def code_of(line):
    return re.sub(r"/\*.*?\*/", " ", line).split("//", 1)[0].strip()


def span(code, index):
    """First and last line of the statement that holds line index, blank lines skipped."""
    lines = [i for i, text in enumerate(code) if text or i == index]
    position = lines.index(index)
    first = last = position
    while first > 0 and (OPEN_END.search(code[lines[first - 1]]) or OPEN_START.match(code[lines[first]])):
        first -= 1
    while last + 1 < len(lines) and (OPEN_END.search(code[lines[last]]) or OPEN_START.match(code[lines[last + 1]])):
        last += 1
    return lines[first], lines[last]


def closing(text, start):
    depth = 0
    for i in range(start, len(text)):
        depth += (text[i] in "([{") - (text[i] in ")]}")
        if depth == 0:
            return i
    return None


def split(statement):
    """(head, body, tail) of an if condition or an assignment, body being the part to guard."""
    condition = CONDITION.match(statement)
    if condition:
        close = closing(statement, condition.end() - 1)
        return close and (statement[:condition.end()], statement[condition.end():close], statement[close:])
    if re.match(r"return\s", statement) and statement.endswith(";") and statement.count(";") == 1:
        return "return ", statement[len("return"):-1].strip(), ";"
    depth = 0
    for i, char in enumerate(statement):
        depth += (char in "([{") - (char in ")]}")
        if depth or char != "=":
            continue
        head, body = statement[:i + 1], statement[i + 1:].strip()
        if statement[i + 1:i + 2] == "=" or not TARGET.fullmatch(head) or head.endswith("<<=") or \
                not body.endswith(";") or body.count(";") != 1:
            return None
        return head + " ", body[:-1], ";"
    return None


def in_generate(code, index):
    """True when line index lies outside every always, initial, final, function and task body."""
    depth = routines = 0
    for text in reversed(code[:index]):
        opened = False
        for word in reversed(BLOCK_WORDS.findall(text)):
            if word == "end":
                depth += 1
            elif word == "begin":
                opened = depth == 0
                depth = max(0, depth - 1)
            elif word in ("endfunction", "endtask"):
                routines += 1
            elif word in ("function", "task"):
                if routines == 0:
                    return False
                routines -= 1
            elif word == "module":
                return True
            elif opened:
                return False
    return True


def guard(tree, rows):
    """Write the rows into the copy in tree behind the select; return the rows that need their own copy."""
    own = []
    for name in sorted({row["file"] for row in rows}):
        path = tree / name
        lines = path.read_text().splitlines()
        code = [code_of(line) for line in lines]
        statements = {}
        for row in (row for row in rows if row["file"] == name):
            index = locate(row, lines)
            first, last = span(code, index)
            old = " ".join(text for text in code[first:last + 1] if text)
            new = " ".join(code_of(row["new"]) if i == index else code[i]
                           for i in range(first, last + 1) if code[i] or i == index)
            old_parts, new_parts = split(old), split(new)
            if not old_parts or not new_parts or old_parts[0::2] != new_parts[0::2]:
                reason = "its change is not inside an assignment, a return or an if condition"
            elif CONDITION.match(old) and in_generate(code, first):
                reason = "its condition is a generate condition, fixed before the simulation starts"
            else:
                statements.setdefault((first, last), [old_parts]).append((row["id"], new_parts[1]))
                continue
            say(f"mutants: row {row['id']} runs on its own copy, because {reason}")
            own.append(row)

        # Keep the line numbers, so that assertion messages name the product's lines
        for (first, last), (parts, *variants) in statements.items():
            head, body, tail = parts
            chain = "".join(f"({SELECT} == {identifier}) ? ({text}) : " for identifier, text in variants)
            indent = lines[first][:len(lines[first]) - len(lines[first].lstrip())]
            lines[first] = f"{indent}{head}{chain}({body}){tail}"
            lines[first + 1:last + 1] = [""] * (last - first)
        path.write_text("\n".join(lines) + "\n")

    (tree / "rtl" / "kw_mutant_pkg.sv").write_text(SELECT_PACKAGE)
    files = (tree / FILE_LIST).read_text().splitlines()
    at = next(i for i, line in enumerate(files) if not line.startswith("+"))
    files.insert(at, "rtl/kw_mutant_pkg.sv")
    (tree / FILE_LIST).write_text("\n".join(files) + "\n")
    return own


def test_line(test):
    """Seed and plusargs of the test's first line in the test list."""
    for line in Path("dv/tests/tests.txt").read_text().splitlines():
        fields = line.split("#", 1)[0].split()
        if fields and fields[0] == test:
            return fields[1], fields[3:]
    raise RowError(f"test {test} is not in dv/tests/tests.txt")


def build_env(root, cache=True):
    # Share one compiler cache between the copies, so that a mutant recompiles only the C++
    # files that its line changes. BASEDIR and NOHASHDIR make the copies' paths match. The
    # builds keep Verilator from concatenating its output files, because the groups depend on
    # the thread count and one changed member would miss the cache for the whole group.
    env = dict(os.environ, MAKEFLAGS="")
    if cache:
        env.update(OBJCACHE="ccache", CCACHE_DIR=str(root / "ccache"), CCACHE_BASEDIR=str(root),
                   CCACHE_NOHASHDIR="1", CCACHE_MAXSIZE="20G", SIM_FLAGS="--output-groups 0")
    return env


def judge(test, output, folder, timeout):
    """Verdict and detail of one test from the runner's output and its test folder."""
    sim, gen = folder / "sim.log", folder / "gen.log"
    if not sim.exists():
        detail = gen.read_text(errors="replace").strip().splitlines()[-1:] if gen.exists() else []
        return "no run", ("no simulation log " + " ".join(detail))[:120]
    sim_text = sim.read_text(errors="replace")
    if "run_tests: timed out" in sim_text:
        return "timed out", f"simulation ran past {timeout} s"
    if re.search(rf"^\s*TEST PASSED {re.escape(test)}\s*$", sim_text, re.M) and \
            re.search(r"^1 passed, 0 failed", output, re.M):
        return "survived", ""

    # Count a failure only when the testbench or an assertion reported it; a crash is no kill
    failed = re.search(r"^\s*TEST FAILED .*$", sim_text, re.M) or \
        re.search(r"^%(Error|Fatal): .*(Assertion failed|\$fatal|\$stop).*$", sim_text, re.M) or \
        re.search(r"^%Error: .*\.sv:\d+: .*$", sim_text, re.M)
    if failed and re.search(r"^0 passed, 1 failed", output, re.M):
        return "killed", failed.group(0).strip()[:140]
    last = sim_text.strip().splitlines()[-1:] if sim_text.strip() else ["empty log"]
    return "unparsed", ("no verdict from the testbench: " + last[0])[:140]


def run_test(tree, test, build, timeout, env, threads=NPROC):
    """Build the copy in tree and run one test; return (verdict, detail, build s, test s)."""
    seed, _ = test_line(test)
    command = ["make", "--no-print-directory", "-C", str(tree), "test", f"TEST={test}", f"SEED={seed}",
               f"SIM_BUILD={build}", "BUILD_DIR=build", f"NPROC={threads}", "SIM_OPT=-O0"]
    log_path = tree / f"mutant_{test}.log"
    start = time.monotonic()
    with open(log_path, "w") as log:
        # Stop the whole build on a time-out, not make alone
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, start_new_session=True,
                                   env=dict(env, TEST_TIMEOUT=str(timeout)))
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timed out", f"make ran past {timeout} s", time.monotonic() - start, 0.0
    elapsed = time.monotonic() - start
    text = log_path.read_text(errors="replace")
    built = re.search(r"^sim: built in (\d+) s", text, re.M)
    build_seconds = float(built.group(1)) if built else elapsed
    if "did not build" in text or "build FAILED" in text or not (tree / "build" / f"sim_{build}" / "Vtb_top").exists():
        return "no build", "", elapsed, 0.0
    verdict, detail = judge(test, text, tree / "build" / "tests" / f"{test}_{seed}", timeout)
    return verdict, detail, build_seconds, max(0.0, elapsed - build_seconds)


def run_one(row, root, build, timeout, env):
    tree = root / f"m{row['id']}"
    try:
        apply(row, tree)
    except RowError as error:
        say(f"mutants: {error}")
        return row, "line gone", str(error)[:140], 0.0, 0.0
    verdict, detail, build_seconds, test_seconds = run_test(tree, row["test"], build, timeout, env)
    return row, verdict, detail, build_seconds, test_seconds


def run_selected(tree, build, identifier, test, timeout, env):
    """Run one test on the built guarded copy with +MUTANT=identifier; return (verdict, detail, s)."""
    seed, plusargs = test_line(test)
    name = f"m{identifier}_{test}"
    listing = tree / "build" / "lists" / f"{name}.txt"
    listing.parent.mkdir(parents=True, exist_ok=True)
    listing.write_text(" ".join([test, seed, "0", *plusargs, f"+MUTANT={identifier}"]) + "\n")
    command = [sys.executable, "scripts/run_tests.py", "--list", str(listing), "--build-dir", "build",
               "--sim-bin", f"build/sim_{build}/Vtb_top", "--test", test, "--seed", seed, "--jobs", "1",
               "--timeout", str(timeout)]
    start = time.monotonic()
    output = subprocess.run(command, cwd=tree, env=env, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True).stdout
    verdict, detail = judge(test, output, tree / "build" / name / f"{test}_{seed}", timeout)
    return verdict, detail, time.monotonic() - start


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
    if not proof.exists() or not shutil.which("eqy"):
        say(f"mutants: row {row['id']} has no proof {proof}, or eqy is not on PATH")
        return False
    work = root / f"eqy_m{row['id']}"
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    shutil.copy2(proof, work)
    result = subprocess.run(["eqy", "-f", proof.name], cwd=work, capture_output=True, text=True, timeout=600)
    return result.returncode == 0 and "DONE (PASS" in result.stdout


def read_results(path):
    if not path.exists():
        return {}
    return {line.split("\t")[0]: line.split("\t") for line in path.read_text().splitlines()
            if line.strip() and not line.startswith("#") and not line.startswith("id\t")}


def write_results(path, header, columns, results):
    # Keep earlier results of rows that this run did not select
    # A result is dropped once its row has left the table or names another test, because it then
    # describes no row of the table.
    tests = {row["id"]: row["test"] for row in read_table()}
    kept = {key: "\t".join(fields) for key, fields in read_results(path).items()
            if len(fields) > 1 and tests.get(key) == fields[1]}
    for fields in results:
        kept[fields[0]] = "\t".join(field.replace("\t", " ") for field in fields)
    body = [kept[key] for key in sorted(kept, key=int)]
    path.write_text("\n".join(header + ["\t".join(columns)] + body) + "\n")


def selected_rows(args):
    rows = read_table()
    if not rows:
        raise RowError(f"{TABLE} has no rows")
    if len(notes("waived")) > 2:
        raise RowError(f"{len(notes('waived'))} waivers in {TABLE}, at most two are allowed")
    if args.ids:
        wanted = {str(i) for i in args.ids}
        rows = [row for row in rows if row["id"] in wanted]
        missing = wanted - {row["id"] for row in rows}
        if missing:
            raise RowError(f"no row {', '.join(sorted(missing, key=int))} in {TABLE}")
    for row in rows:
        test_line(row["test"])
        locate(row, Path(row["file"]).read_text().splitlines())
    return rows


def conclude(results, root, start):
    """Prove the noted survivors, print the counts and return the exit status."""
    proofs, waivers = notes("equivalent"), notes("waived")
    for result in results:
        row, verdict = result[0], result[1]
        if verdict == "survived" and row["id"] in proofs:
            proved = equivalent(row, root)
            result[1] = "equivalent" if proved else "survived"
            result[2] = f"eqy {'proved' if proved else 'did not prove'} m{row['id']}.eqy"
            say(f"mutants: row {row['id']} {result[2]}")
    counts = {}
    for result in results:
        counts[result[1]] = counts.get(result[1], 0) + 1
    say("mutants: " + ", ".join(f"{n} {v}" for v, n in sorted(counts.items())) +
        f" in {time.monotonic() - start:.0f} s")
    waived = [result[0]["id"] for result in results if result[1] == "survived" and result[0]["id"] in waivers]
    for identifier in waived:
        say(f"mutants: survivor {identifier} waived: {waivers[identifier]}")
    bad = [result[0]["id"] for result in results
           if result[1] not in ("killed", "equivalent") and result[0]["id"] not in waived]
    if bad:
        say("mutants: FAILED, not killed: " + ", ".join(bad))
        return 1
    say("mutants: PASSED")
    return 0


def run(args):
    """Apply each row to its own copy, build it and run the row's test."""
    try:
        rows = selected_rows(args)
    except RowError as error:
        say(f"mutants: FAILED, {error}")
        return 1
    if not shutil.which("ccache"):
        say("mutants: FAILED, ccache is not on PATH (apt-get install ccache)")
        return 1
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
            results.append([row, verdict, detail, build_seconds, test_seconds])
            say(f"[{len(results)}/{len(rows)}] {verdict} mutant {row['id']} ({row['file']}:{row['line']} "
                f"{row['operator']}, test {row['test']}, build {build_seconds:.0f} s, test {test_seconds:.0f} s) "
                f"{detail}")
    status = conclude(results, root, start)
    write_results(RESULTS, ["# Results of scripts/mutants.py run, each row on its own copy, with build and "
                            "test times in seconds."],
                  ["id", "test", "verdict", "build_s", "test_s", "detail"],
                  [[row["id"], row["test"], verdict, f"{build:.0f}", f"{test:.0f}", detail]
                   for row, verdict, detail, build, test in results])
    say(f"mutants: results in {RESULTS}")
    return status


def switched(args):
    """Build one guarded copy of every row and run each row's test with its select."""
    try:
        rows = selected_rows(args)
        tree = Path(args.build_dir).resolve() / "guarded"
        copy_sources(tree)
        own = guard(tree, rows)
    except RowError as error:
        say(f"mutants: FAILED, {error}")
        return 1
    root = tree.parent
    tests = sorted({row["test"] for row in rows})
    env = dict(build_env(root, cache=False), SIM_BUILD=args.build, SIM_OPT=args.opt)
    start = time.monotonic()
    guarded_rows = [row for row in rows if row not in own]
    say(f"mutants: {len(guarded_rows)} rows guarded in {tree}, {len(own)} on their own copies, "
        f"{args.jobs} jobs")

    # Build the guarded copy beside the own copies, then run every test unmutated and each row's test
    results, base = [], []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        copies = [pool.submit(run_one, row, root, args.build, args.build_timeout, env) for row in own]
        say(f"mutants: building the guarded copy at {args.build}")
        building = subprocess.Popen(["make", "--no-print-directory", "-C", str(tree), "sim", "BUILD_DIR=build",
                                     f"NPROC={args.jobs}"], env=env)
        _, code, usage = os.wait4(building.pid, 0)
        building.returncode = os.waitstatus_to_exitcode(code)
        if building.returncode != 0:
            say(f"mutants: FAILED, the guarded copy did not build; a row named at an error line may need "
                f"its own copy (log in {tree}/build)")
            return 1
        say(f"mutants: guarded copy built in {time.monotonic() - start:.0f} s, "
            f"{usage.ru_utime + usage.ru_stime:.0f} s of CPU time")
        jobs = {pool.submit(run_selected, tree, args.build, 0, test, args.timeout, env): ("0", test)
                for test in tests}
        jobs.update({pool.submit(run_selected, tree, args.build, row["id"], row["test"], args.timeout, env):
                     (row, row["test"]) for row in guarded_rows})
        for future in concurrent.futures.as_completed(jobs):
            row, test = jobs[future]
            verdict, detail, seconds = future.result()
            if row == "0":
                base.append((test, verdict))
                say(f"mutants: unmutated {test} {'passed' if verdict == 'survived' else verdict} "
                    f"in {seconds:.0f} s {detail}")
                continue
            results.append([row, verdict, detail, seconds])
            say(f"[{len(results)}/{len(rows)}] {verdict} mutant {row['id']} ({row['file']}:{row['line']} "
                f"{row['operator']}, test {test}, {seconds:.0f} s) {detail}")
        for future in concurrent.futures.as_completed(copies):
            row, verdict, detail, own_build, test_seconds = future.result()
            results.append([row, verdict, detail, test_seconds])
            say(f"[{len(results)}/{len(rows)}] {verdict} mutant {row['id']} on its own copy "
                f"({row['file']}:{row['line']}, build {own_build:.0f} s, test {test_seconds:.0f} s) {detail}")
    broken = [test for test, verdict in base if verdict != "survived"]
    if broken:
        say("mutants: FAILED, these tests do not pass unmutated: " + ", ".join(broken))
        return 1

    status = conclude(results, root, start)
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    say(f"mutants: {usage.ru_utime + usage.ru_stime:.0f} s of CPU time in all")

    # Compare with the verdicts of the rows' own copies
    copied = read_results(RESULTS)
    differ = [result[0]["id"] for result in results
              if result[0]["id"] in copied and copied[result[0]["id"]][1:3] != [result[0]["test"], result[1]]]
    same = sum(1 for result in results if result[0]["id"] in copied) - len(differ)
    say(f"mutants: {same} rows agree with the verdict of their own copy in {RESULTS}"
        + (f", these differ: {', '.join(differ)}" if differ else ""))
    write_results(GUARDED_RESULTS,
                  ["# Results of scripts/mutants.py guarded, every row in one build, with test times in seconds",
                   f"# and the verdict of the row's own copy from {RESULTS.name} for the same test."],
                  ["id", "test", "verdict", "test_s", "own_copy", "detail"],
                  [[row["id"], row["test"], verdict, f"{seconds:.0f}",
                    copied[row["id"]][2] if row["id"] in copied and copied[row["id"]][1] == row["test"] else "",
                    detail] for row, verdict, detail, seconds in results])
    say(f"mutants: results in {GUARDED_RESULTS}")
    return status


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

        # Drop the results of rows that have left the table
        if line.strip() and not line.startswith("#") and fields[0] != "id" and fields[0] not in rows:
            say(f"prove: dropping the result of row {fields[0]}, which is no longer in {TABLE}")
            continue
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
    drawing.add_argument("--files", nargs="+", metavar="FILE", help="draw only from these unit files")
    running = sub.add_parser("run", help="apply each row to a copy and run its test")
    running.add_argument("--build-dir", default="build/mutants")
    running.add_argument("--build", default="KW_CFG_SMALL")
    running.add_argument("--jobs", type=int, default=2)
    running.add_argument("--timeout", type=int, default=1800, help="wall-clock limit of one build and test")
    running.add_argument("ids", nargs="*", type=int)
    switching = sub.add_parser("guarded", help="build every row into one guarded copy and run each row's test")
    switching.add_argument("--build-dir", default="build/mutants")
    switching.add_argument("--build", default="KW_CFG_SMALL")
    switching.add_argument("--jobs", type=int, default=os.cpu_count())
    switching.add_argument("--opt", default="-O0", help="gcc level of the evaluation code")
    switching.add_argument("--timeout", type=int, default=600, help="wall-clock limit of one test")
    switching.add_argument("--build-timeout", type=int, default=3600,
                           help="wall-clock limit of the build and test of a row on its own copy")
    switching.add_argument("ids", nargs="*", type=int)
    proving = sub.add_parser("prove", help="run the eqy proofs of survivors in the results file")
    proving.add_argument("--build-dir", default="build/mutants")
    args = parser.parse_args()
    return {"draw": draw, "run": run, "guarded": switched, "prove": prove}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
