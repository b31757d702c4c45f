#!/usr/bin/env python3
# Coverage run and report

import argparse
import concurrent.futures
import fnmatch
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from run_tests import GENERATOR, TEST_LIST, last_failure, read_test_list, run_logged  # noqa: E402

TARGET = 90.0
CI_LIST = Path("dv/coverage/ci_tests.txt")
COVER_SOURCE = Path("dv/tb/kw_cover_pkg.sv")


def say(text):
    print(text, flush=True)


def run_test(test, out_root, sim_bin, timeout):
    start = time.monotonic()
    passed, reason, data = run_one(test, out_root, sim_bin, timeout)
    seconds = time.monotonic() - start
    (out_root / f"{test['name']}_{test['seed']}" / "seconds.txt").write_text(f"{seconds:.1f}\n")
    return passed, reason, data, seconds


def last_seconds(test, out_root):
    # Start the tests that took longest in the last run first, to shorten the run
    try:
        return float((out_root / f"{test['name']}_{test['seed']}" / "seconds.txt").read_text())
    except (OSError, ValueError):
        return 0.0


def run_one(test, out_root, sim_bin, timeout):
    name, seed = test["name"], test["seed"]
    out = out_root / f"{name}_{seed}"
    out.mkdir(parents=True, exist_ok=True)
    data = out / "coverage.dat"
    if data.exists():
        data.unlink()

    # Generate the feed and the frames
    code, text = run_logged(
        [sys.executable, str(GENERATOR), "--test", name, "--seed", str(seed), "--out", str(out), *test["plusargs"]],
        out / "gen.log",
        timeout,
    )
    if code != 0:
        return False, f"generator exit {code}: {last_failure(text)}", None

    # Simulate, with the coverage file in the run folder
    command = [
        str(sim_bin),
        f"+TEST={name}",
        f"+SEED={seed}",
        f"+FEED={out / 'feed.txt'}",
        f"+FRAMES={out / 'frames.txt'}",
        "+verilator+rand+reset+2",
        f"+verilator+seed+{seed}",
        f"+verilator+coverage+file+{data}",
        *test["plusargs"],
    ]
    (out / "command.txt").write_text(" ".join(command) + "\n")
    code, text = run_logged(command, out / "sim.log", timeout)
    passed = code == 0 and re.search(rf"^\s*TEST PASSED {re.escape(name)}\s*$", text, re.M)
    reason = "" if passed else f"exit {code}: {last_failure(text)}"
    return bool(passed), reason, data if data.exists() else None


# Coverage data file: C '<\001key\002value...>' count
POINT = re.compile(r"^C '(.*)' (\d+)\s*$")


def read_points(path):
    points = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if number == 1 and line.startswith("#"):
            continue
        match = POINT.match(line)
        if not match:
            raise ValueError(f"{path}:{number}: unparsed line: {line[:80]}")
        fields = {}
        for item in match.group(1).split("\001")[1:]:
            key, _, value = item.partition("\002")
            fields[key] = value
        fields["count"] = int(match.group(2))
        fields["key"] = match.group(1)
        points.append(fields)
    return points


def point_lines(point):
    """Source lines of a line or branch point, from its S field or else its line."""
    lines = set()
    for part in point.get("S", "").split(","):
        if "-" in part:
            first, last = part.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines or {int(point["l"])}


def read_exclusions(path):
    """Each line: file glob | line, branch, branch:<arm> or all | text:, after:, function:<regex> or file: | reason."""
    rules = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in line.split(" | ")]
        points, _, arm = fields[1].partition(":") if len(fields) == 4 else ("", "", "")
        if len(fields) != 4 or points not in ("line", "branch", "all") or (arm and points != "branch") \
                or not fields[3]:
            raise ValueError(f"{path}:{number}: expected 'file | line|branch[:arm]|all | text:RE, after:RE, "
                             "function:RE or file: | reason'")
        kind, _, pattern = fields[2].partition(":")
        if kind not in ("text", "after", "function", "file") or (kind != "file") != bool(pattern):
            raise ValueError(f"{path}:{number}: the match must be text:RE, after:RE, function:RE or file:")
        rules.append(
            {"where": f"{path}:{number}", "glob": fields[0], "points": points, "arm": arm, "kind": kind,
             "regex": re.compile(pattern) if pattern else None, "reason": fields[3], "matched": 0, "hit": []}
        )
    return rules


def source_text(path, cache):
    if path not in cache:
        cache[path] = Path(path).read_text(errors="replace").splitlines() if Path(path).exists() else None
    return cache[path]


def excluded_lines(rule, text):
    """Line numbers of an 'after' rule (a matching line to the next endmodule) or of a 'function' rule (the
    function whose name matches, from its header to its endfunction)."""
    if rule["kind"] == "function":
        start = re.compile(rf"^\s*function\b[^;(]*\b(?:{rule['regex'].pattern})\s*\(")
        end = re.compile(r"^\s*endfunction\b")
    else:
        start = rule["regex"]
        end = re.compile(r"^\s*endmodule\b")
    lines = set()
    inside = False
    for number, line in enumerate(text, 1):
        if not inside and start.search(line):
            inside = True
        if inside:
            lines.add(number)
            if end.search(line):
                inside = False
    return lines


def is_excluded(point, kind, rules, cache):
    text = source_text(point["f"], cache)
    for rule in rules:
        if not fnmatch.fnmatch(point["f"], rule["glob"]) or rule["points"] not in (kind, "all"):
            continue
        if rule["arm"] and point.get("o") != rule["arm"]:
            continue
        hit = False
        if rule["kind"] == "file":
            hit = True
        elif text is not None and rule["kind"] == "text":
            line = int(point["l"])
            hit = 0 < line <= len(text) and bool(rule["regex"].search(text[line - 1]))
        elif text is not None and rule["kind"] in ("after", "function"):
            key = (id(rule), point["f"])
            if key not in cache:
                cache[key] = excluded_lines(rule, text)
            hit = int(point["l"]) in cache[key]
        if hit:
            rule["matched"] += 1
            if point["count"] > 0:
                rule["hit"].append(f"{point['f']}:{point['l']} {kind} {point.get('o', '')}".rstrip())
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else None


def share(hit, total):
    value = percent(hit, total)
    return f"{hit:5d}/{total:<5d} " + ("   n/a " if value is None else f"{value:6.1f}%")


def report(points, rules, rtl_glob, out):
    cache = {}
    files = {}
    excluded = 0
    for point in points:
        kind = point.get("t")
        if kind not in ("line", "branch") or not fnmatch.fnmatch(point.get("f", ""), rtl_glob):
            continue
        if is_excluded(point, kind, rules, cache):
            excluded += 1
            continue
        entry = files.setdefault(point["f"], {"lines": {}, "branches": [0, 0], "uncovered": []})
        if kind == "line":
            for line in point_lines(point):
                entry["lines"][line] = max(entry["lines"].get(line, 0), point["count"])
        else:
            entry["branches"][1] += 1
            entry["branches"][0] += point["count"] > 0
        if point["count"] == 0:
            entry["uncovered"].append(f"{point['f']}:{point['l']} {kind} {point.get('o', '')}")

    rows = []
    total = [0, 0, 0, 0]
    for name in sorted(files):
        entry = files[name]
        lines_hit = sum(1 for count in entry["lines"].values() if count > 0)
        lines_all = len(entry["lines"])
        branch_hit, branch_all = entry["branches"]
        total = [total[0] + lines_hit, total[1] + lines_all, total[2] + branch_hit, total[3] + branch_all]
        rows.append(f"{name:40s} {share(lines_hit, lines_all)}   {share(branch_hit, branch_all)}")
    rows.append(f"{'total':40s} {share(total[0], total[1])}   {share(total[2], total[3])}")
    (out / "uncovered.txt").write_text(
        "\n".join(item for name in sorted(files) for item in files[name]["uncovered"]) + "\n")
    return rows, total, excluded


def user_bins(points):
    groups = {}
    for point in points:
        if point.get("t") != "covergroup":
            continue
        name = point.get("h", point.get("page", "?"))
        group = point.get("page", "?").split("/", 1)[-1].replace("__vlAnonCG_", "")
        name = name.replace("__vlAnonCG_", "")
        groups.setdefault(group, []).append((name, point["count"]))
    return groups


def statements(text):
    """Split at semicolons and at closing braces outside any brace."""
    parts = []
    depth = 0
    current = ""
    for char in text:
        current += char
        if char == "{":
            depth += 1
        elif char == "}":
            depth -= 1
            if depth < 0:
                raise ValueError(f"unbalanced brace in '{current.strip()[:60]}'")
        if depth == 0 and char in ";}":
            parts.append(current.strip().rstrip(";").strip())
            current = ""
    if current.strip() or depth:
        raise ValueError(f"unfinished statement '{current.strip()[:60]}'")
    return [part for part in parts if part]


def bin_count(values):
    """Values of an array bin, which Verilator numbers from 0 whatever their values."""
    count = 0
    for value in (item.strip() for item in values.split(",")):
        single = re.fullmatch(r"-?\d+", value)
        span = re.fullmatch(r"\[\s*(-?\d+)\s*:\s*(-?\d+)\s*\]", value)
        if single:
            count += 1
        elif span and int(span.group(2)) >= int(span.group(1)):
            count += int(span.group(2)) - int(span.group(1)) + 1
        else:
            raise ValueError(f"array bin value '{value}' is not a number or a bounded range")
    return count


def declared_bins(path):
    """Bins of every covergroup in the testbench source, as group name to a set of 'item.bin' names."""
    text = re.sub(r"//[^\n]*", "", path.read_text())
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    groups = {}
    for match in re.finditer(r"\bcovergroup\s+(\w+)[^;]*;(.*?)\bendgroup\b", text, re.S):
        group, body = match.groups()
        items = {}
        for statement in statements(body):
            point = re.fullmatch(r"(\w+)\s*:\s*coverpoint\s+[^{]+\{(.*)\}", statement, re.S)
            cross = re.fullmatch(r"(\w+)\s*:\s*cross\s+(\w+(?:\s*,\s*\w+)+)", statement, re.S)
            if point:
                names = []
                for item in statements(point.group(2)):
                    declared = re.fullmatch(r"bins\s+(\w+)\s*(\[\s*\])?\s*=\s*\{(.*)\}", item, re.S)
                    if not declared:
                        raise ValueError(f"{path}: {group}.{point.group(1)}: unparsed bin '{item[:60]}'")
                    name, array, values = declared.groups()
                    names += [f"{name}[{index}]" for index in range(bin_count(values))] if array else [name]
                items[point.group(1)] = names
            elif cross:
                names = [""]
                for member in (name.strip() for name in cross.group(2).split(",")):
                    if member not in items:
                        raise ValueError(f"{path}: {group}.{cross.group(1)} crosses unknown {member}")
                    names = [f"{done}_x_{name}" if done else name for done in names for name in items[member]]
                items[cross.group(1)] = names
            else:
                raise ValueError(f"{path}: {group}: unparsed statement '{' '.join(statement.split())[:60]}'")
        if group in groups or not items:
            raise ValueError(f"{path}: covergroup {group} is repeated or has no coverpoint")
        groups[group] = {f"{item}.{name}" for item, names in items.items() for name in names}
    if not groups:
        raise ValueError(f"{path}: no covergroup found")
    return groups


def counted(point, rules, rtl_glob, cache):
    """Whether a point counts towards the figures: a bin, or a line or branch of the RTL not excluded."""
    kind = point.get("t")
    if kind == "covergroup":
        return True
    if kind not in ("line", "branch") or not fnmatch.fnmatch(point.get("f", ""), rtl_glob):
        return False
    return not is_excluded(point, kind, rules, cache)


def reached_points(tests, runs, sim_bin, rules, rtl_glob):
    """Counted points that each test's run reached, and each run's time."""
    built = sim_bin.stat().st_mtime
    reached = {}
    seconds = {}
    considered = {}
    cache = {}
    for test in tests:
        label = f"{test['name']}_{test['seed']}"
        data = runs / label / "coverage.dat"
        if not data.exists() or data.stat().st_mtime < built:
            if test["known_issue"]:
                continue
            raise ValueError(f"{data} is missing or older than {sim_bin}; run make coverage first")
        # A test that never creates the covergroups writes none of their bins, so judge each point as it comes
        reached[label] = set()
        for point in read_points(data):
            if point["count"] > 0:
                if point["key"] not in considered:
                    considered[point["key"]] = counted(point, rules, rtl_glob, cache)
                if considered[point["key"]]:
                    reached[label].add(point["key"])
        seconds[label] = max(last_seconds(test, runs), 1.0)
    if not reached:
        raise ValueError("no test wrote coverage data")
    return reached, seconds


def check_ci_list(whole, ci_list, runs, sim_bin, rules, rtl_glob):
    """Points that the whole list reached and the tests of the CI list did not, from the same runs."""
    ci_tests = read_test_list(ci_list)
    strays = check_subset(ci_tests, whole)
    if strays:
        raise ValueError(strays[0])
    reached, _ = reached_points(whole, runs, sim_bin, rules, rtl_glob)
    goal = set().union(*reached.values())
    labels = {f"{test['name']}_{test['seed']}" for test in ci_tests}
    have = set().union(*(reached[label] for label in labels if label in reached))
    missed = []
    for key in sorted(goal - have):
        fields = dict(item.partition("\002")[::2] for item in key.split("\001")[1:])
        if fields.get("t") == "covergroup":
            missed.append(f"bin {fields.get('h', '?').replace('__vlAnonCG_', '')}")
        else:
            missed.append(f"{fields.get('f', '?')}:{fields.get('l', '?')} {fields.get('t', '?')} "
                          f"{fields.get('o', '')}".rstrip())
    return len(goal), missed


def select(tests, runs, sim_bin, rules, rtl_glob, out):
    """Write the fewest tests, cheapest first, whose runs reach every point that the whole list reached."""
    reached, seconds = reached_points(tests, runs, sim_bin, rules, rtl_glob)

    # Take the test that adds the most points per second until nothing is left, then drop any test that
    # the others make redundant
    goal = set().union(*reached.values())
    chosen = []
    have = set()
    while have != goal:
        best = max(reached, key=lambda label: (len(reached[label] - have) / seconds[label], -seconds[label]))
        chosen.append(best)
        have |= reached[best]
    for label in sorted(chosen, key=lambda label: -seconds[label]):
        others = [other for other in chosen if other != label]
        if others and set().union(*(reached[other] for other in others)) == goal:
            chosen = others

    # Write the chosen lines longest first, the order in which a run without earlier times starts them
    by_label = {f"{test['name']}_{test['seed']}": test for test in tests}
    lines = [
        "# Coverage tests for CI",
        f"# Written by scripts/coverage.py --select-into from a run of every test of {TEST_LIST}.",
        f"# These tests reached the {len(goal)} coverage points (line blocks, branches and bins) that the whole",
        "# list reached in the run they were chosen from.",
        "# name seed known_issue [plusargs]",
    ]
    for label in sorted(chosen, key=lambda label: -seconds[label]):
        test = by_label[label]
        text = " ".join([test["name"], str(test["seed"]), "1" if test["known_issue"] else "0", *test["plusargs"]])
        lines.append(f"{text:60s} # {seconds[label]:.0f} s")
    out.write_text("\n".join(lines) + "\n")
    return [by_label[label] for label in chosen], len(goal), sum(seconds[label] for label in chosen), \
        sum(seconds.values())


def check_subset(tests, whole):
    """A list other than the whole one must copy its lines, so that its runs match the whole list's."""
    lines = {(test["name"], test["seed"], test["known_issue"], tuple(test["plusargs"])) for test in whole}
    return [f"{test['name']} seed {test['seed']} is not a line of {TEST_LIST}" for test in tests
            if (test["name"], test["seed"], test["known_issue"], tuple(test["plusargs"])) not in lines]


def main():
    parser = argparse.ArgumentParser(description="Run the top-level tests with coverage and report it.")
    parser.add_argument("--build-dir", type=Path, required=True, help="folder of the runs and the report")
    parser.add_argument("--sim-bin", type=Path, required=True)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--exclusions", type=Path, required=True)
    parser.add_argument("--build-name", default="KW_CFG_SMALL")
    parser.add_argument("--list", type=Path, default=TEST_LIST, help="tests to run, lines of the whole list")
    parser.add_argument("--rtl", default="rtl/*.sv", help="files that count, as a glob")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--report-only", action="store_true", help="report the merged data of the last run")
    parser.add_argument("--select-into", type=Path,
                        help="after a run of the whole list, write the tests that reach the same points")
    parser.add_argument("--covergroups", type=Path, default=COVER_SOURCE,
                        help="testbench source whose covergroups and bins the data must hold")
    parser.add_argument("--ci-list", type=Path, default=CI_LIST,
                        help="after a run of the whole list, check that these tests reach the same points")
    args = parser.parse_args()
    start = time.monotonic()
    failures = []

    # Refuse to run without its inputs
    for path in (TEST_LIST, args.list, GENERATOR, args.exclusions, args.sim_bin, args.covergroups):
        if not path.exists():
            say(f"coverage: FAILED, {path} is missing")
            return 1
    if shutil.which("verilator_coverage") is None:
        say("coverage: FAILED, verilator_coverage is not on PATH")
        return 1
    if args.select_into and args.list != TEST_LIST:
        say(f"coverage: FAILED, --select-into needs a run of {TEST_LIST}")
        return 1
    try:
        whole = read_test_list(TEST_LIST)
        tests = read_test_list(args.list)
        rules = read_exclusions(args.exclusions)
        expected = declared_bins(args.covergroups)
    except ValueError as error:
        say(f"coverage: FAILED, {error}")
        return 1
    say(f"coverage: expecting {len(expected)} covergroups with {sum(map(len, expected.values()))} bins "
        f"from {args.covergroups}")
    if not tests:
        say(f"coverage: FAILED, {args.list} lists no test")
        return 1
    strays = check_subset(tests, whole)
    if strays:
        for stray in strays:
            say(f"coverage: {stray}")
        say("coverage: FAILED")
        return 1

    args.build_dir.mkdir(parents=True, exist_ok=True)
    runs = args.build_dir / "runs"
    merged = args.build_dir / "merged.dat"
    if not args.report_only:
        # Run every test of the list
        say(f"coverage: running {len(tests)} tests of {args.list} at {args.build_name}, {args.jobs} at a time")
        data_files = []
        tests.sort(key=lambda test: -last_seconds(test, runs))
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            futures = {pool.submit(run_test, test, runs, args.sim_bin, args.timeout): test for test in tests}
            for done, future in enumerate(concurrent.futures.as_completed(futures), 1):
                test = futures[future]
                passed, reason, data, seconds = future.result()
                label = f"{test['name']} seed {test['seed']} {' '.join(test['plusargs'])}".rstrip()
                verdict = "PASS" if passed else ("KNOWN" if test["known_issue"] else "FAIL")
                say(f"[{done}/{len(tests)}] {verdict} {label} ({seconds:.0f} s){': ' + reason if reason else ''}")
                if not passed and not test["known_issue"]:
                    failures.append(f"{label} failed")
                if data is None:
                    if not test["known_issue"]:
                        failures.append(f"{label} wrote no coverage data")
                    else:
                        say(f"coverage: {label} is a known issue and wrote no coverage data")
                else:
                    data_files.append(data)
        say(f"coverage: tests took {time.monotonic() - start:.0f} s")
        if not data_files:
            say("coverage: FAILED, no coverage data")
            return 1

        # Merge and annotate with the standard tool
        say(f"coverage: merging {len(data_files)} data files into {merged}")
        if merged.exists():
            merged.unlink()
        subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, sorted(data_files))], check=True,
                       stdout=subprocess.DEVNULL)
        subprocess.run(["verilator_coverage", "--annotate", str(args.build_dir / "annotated"), "--annotate-min", "1",
                        str(merged)], check=True, stdout=subprocess.DEVNULL)
    if not merged.exists():
        say(f"coverage: FAILED, {merged} is missing")
        return 1
    try:
        points = read_points(merged)
    except ValueError as error:
        say(f"coverage: FAILED, {error}")
        return 1

    # Lines and branches of the RTL
    rows, total, excluded = report(points, rules, args.rtl, args.build_dir)
    lines = [f"Coverage of {args.rtl} at {args.build_name} from {len(tests)} tests of {args.list}",
             f"{'file':40s} {'lines':>19s}   {'branches':>19s}", *rows]
    if total[1] == 0 or total[3] == 0:
        failures.append("the data holds no line or branch point of the RTL")
    for kind, hit, count in (("lines", total[0], total[1]), ("branches", total[2], total[3])):
        if count and percent(hit, count) < TARGET:
            failures.append(f"{kind} at {percent(hit, count):.1f}%, under {TARGET:.0f}%")

    # Exclusions, each of which must match only points that no test reached
    lines.append("")
    lines.append(f"{excluded} points excluded by {args.exclusions}")
    for rule in rules:
        lines.append(f"  {rule['where']}: {rule['matched']} points")
        if rule["matched"] == 0:
            failures.append(f"exclusion {rule['where']} matches no coverage point")
        for where in rule["hit"]:
            failures.append(f"exclusion {rule['where']} matches {where}, which a test reached")

    # Cover points of the test plan
    # A covergroup that no test constructs writes no bin at all, so every group and bin of the
    # testbench source must be found in the data.
    groups = user_bins(points)
    if not groups:
        failures.append("the data holds no covergroup bin")
    lines.append("")
    lines.append(f"{'covergroup':40s} {'bins hit':>10s}")
    bins_hit = bins_all = 0
    for group in sorted(set(groups) | set(expected)):
        if group not in groups:
            lines.append(f"{group:40s} {'absent':>9s}")
            failures.append(f"covergroup {group} of {args.covergroups} is not in the data, no test constructed it")
            continue
        if group not in expected:
            failures.append(f"covergroup {group} of the data is not declared in {args.covergroups}")
        bins = groups[group]
        hit = sum(1 for _, count in bins if count > 0)
        bins_hit, bins_all = bins_hit + hit, bins_all + len(bins)
        lines.append(f"{group:40s} {hit:4d}/{len(bins):<4d}")
        for name, count in bins:
            if count == 0:
                lines.append(f"  unhit {name}")
                failures.append(f"bin {name} unhit")
        found = {name.split(".", 1)[-1] for name, _ in bins}
        for name in sorted(expected.get(group, set()) - found):
            lines.append(f"  absent {group}.{name}")
            failures.append(f"bin {group}.{name} of {args.covergroups} is not in the data")
        for name in sorted(found - expected.get(group, found)):
            failures.append(f"bin {group}.{name} of the data is not declared in {args.covergroups}")
    lines.append(f"{'total':40s} {bins_hit:4d}/{bins_all:<4d}")
    lines.append(f"{len(set(groups) & set(expected))} of the {len(expected)} covergroups of {args.covergroups} "
                 f"in the data")

    text = "\n".join(lines) + "\n"
    (args.build_dir / "report.txt").write_text(text)
    say(text.rstrip())
    say(f"coverage: uncovered points in {args.build_dir / 'uncovered.txt'}, annotated sources in "
        f"{args.build_dir / 'annotated'}")

    # Check the CI list against this run of the whole list
    if args.list == TEST_LIST and not args.select_into:
        try:
            goal, missed = check_ci_list(whole, args.ci_list, runs, args.sim_bin, read_exclusions(args.exclusions),
                                         args.rtl)
        except (OSError, ValueError) as error:
            failures.append(f"the CI list could not be checked: {error}")
        else:
            say(f"coverage: the tests of {args.ci_list} reach {goal - len(missed)} of the {goal} points "
                f"that the whole list reached")
            # Name the first few missed points, which is enough to tell why
            for where in missed[:20]:
                failures.append(f"{args.ci_list} misses {where}")
            if len(missed) > 20:
                failures.append(f"{args.ci_list} misses {len(missed) - 20} more points")
            if missed:
                failures.append(f"{args.ci_list} is stale, run make coverage-select and commit it")

    # Choose the tests for CI from this run
    if args.select_into and not failures:
        try:
            chosen, goal, chosen_seconds, all_seconds = select(whole, runs, args.sim_bin, read_exclusions(args.exclusions),
                                                               args.rtl, args.select_into)
        except ValueError as error:
            failures.append(str(error))
        else:
            say(f"coverage: wrote {len(chosen)} tests to {args.select_into}, which reach all {goal} points "
                f"in {chosen_seconds:.0f} s of test time of the whole list's {all_seconds:.0f} s")

    say(f"coverage: {time.monotonic() - start:.0f} s in all")
    if failures:
        for failure in failures:
            say(f"coverage: {failure}")
        say("coverage: FAILED")
        return 1
    say("coverage: PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
