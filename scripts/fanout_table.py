#!/usr/bin/env python3
"""Fan-out table of the shipped and layout builds"""

import argparse
import hashlib
import os
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
SHIPPED = "KW_CFG"
FRONT_UNITS = {"kw_ingress", "kw_arbiter", "kw_msgsplit", "kw_extract"}
SHOWN_SOURCES = 4
SHOWN_ROWS = 20


def fail(message):
    print(f"fanout: FAILED, {message}")
    sys.exit(1)


# Hash the RTL that the extraction of a unit reads and the synthesis settings. The top files of the
# other units are left out, because the extraction keeps only their port lists.
def sources_hash(unit):
    units = os.environ.get("KW_UNITS", "").split()
    if not units:
        fail("KW_UNITS is not set")
    kept = FRONT_UNITS if unit == "kw_front" else set(units) if unit == "kw_top" else {unit}
    others = {f"{name}.sv" for name in set(units) - kept}
    digest = hashlib.sha256()
    files = [path for path in sorted((ROOT / "rtl").iterdir())
             if path.suffix in (".sv", ".svh", ".f") and path.name not in others]
    for path in files + [ROOT / "syn/config.mk"]:
        digest.update(path.name.encode() + b"\0" + path.read_bytes())
    return digest.hexdigest()[:16]


# Read the fan-out file of one synthesis, or give the reason it cannot be used
def read_fanout(unit_dir, unit, build):
    path = unit_dir / "fanout.txt"
    if not path.is_file():
        return None, f"{path} is missing"
    data = {"drivers": [], "excluded": [], "inputs": {}, "outputs": {}}
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) == 2 and fields[0] in ("build", "sources"):
            data[fields[0]] = fields[1]
        elif len(fields) == 5 and fields[0] in ("largest", "driver"):
            row = (int(fields[1]), fields[2], fields[3], fields[4])
            if fields[0] == "largest":
                data["largest"] = row
            else:
                data["drivers"].append(row)
        elif len(fields) == 4 and fields[0] == "excluded":
            data["excluded"].append((int(fields[1]), fields[2], fields[3]))
        elif len(fields) == 8 and fields[0] == "input":
            data["inputs"][fields[1]] = (int(fields[2]), fields[3], int(fields[4]), fields[5],
                                         float(fields[6]), fields[7])
        elif len(fields) == 4 and fields[0] == "output":
            data["outputs"][fields[1]] = (fields[2], fields[3])
        else:
            fail(f"unparsed line in {path}: {line}")
    if not {"build", "sources", "largest"} <= data.keys():
        fail(f"{path} lacks its build, sources or largest line")
    if data["build"] != build:
        return None, f"{path} is of {data['build']}, not {build}"
    if data["sources"] != sources_hash(unit):
        return None, f"{path} comes from other RTL or settings than the working tree"
    return data, ""


def signal_text(signal):
    sources = signal.split(",")
    shown = ", ".join(f"`{source}`" for source in sources[:SHOWN_SOURCES])
    more = len(sources) - SHOWN_SOURCES
    return shown + (f" and {more} more" if more > 0 else "")


# A flop or port is named by itself, and a gate or a flop that synthesis named by its sources
def driver_text(row):
    loads, kind, name, signal = row
    if signal == kind_signal(name):
        return f"{kind} `{name}`"
    return f"{kind} `{name}` of {signal_text(signal)}"


def kind_signal(name):
    return re.sub(r"\[[0-9]+\]", "", re.sub(r"\$_[^/]*", "", name))


def table(args):
    lines = [f"| Unit | Largest at `{SHIPPED}` | Driver | Layout build "
             "| Largest at the layout build | Driver | Drivers over the layout build |",
             "|---|---:|---|---|---:|---|---:|"]
    over = []
    problems = []
    for item in args.units:
        unit, _, layout_build = item.partition(":")
        print(f"fanout: reading {unit} at {SHIPPED} and {layout_build}")
        shipped, reason = read_fanout(args.syn_dir / unit, unit, SHIPPED)
        if shipped is None:
            problems.append(f"{unit} at {SHIPPED}: {reason} (run make synth-unit UNIT={unit})")
        layout, reason = read_fanout(args.layout_dir / unit, unit, layout_build)
        if layout is None:
            problems.append(f"{unit} at {layout_build}: {reason}")
        if shipped is None or layout is None:
            cells = [["missing", ""] if data is None
                     else [f"{data['largest'][0]:,}", driver_text(data["largest"])]
                     for data in (shipped, layout)]
            lines.append(f"| `{unit}` | {' | '.join(cells[0])} | `{layout_build}` "
                         f"| {' | '.join(cells[1])} | not compared |")
            continue

        # Largest fan-out of each signal at the layout build. A signal that is not listed drives
        # at most the floor of the list, which is below every listed driver.
        signal_largest = {}
        for loads, _, _, signal in layout["drivers"]:
            signal_largest[signal] = max(loads, signal_largest.get(signal, 0))
        unit_over = [(unit, row, signal_largest.get(row[3], 0)) for row in shipped["drivers"]
                     if row[0] > signal_largest.get(row[3], 0)]
        over += unit_over
        lines.append(f"| `{unit}` | {shipped['largest'][0]:,} | {driver_text(shipped['largest'])} "
                     f"| `{layout_build}` | {layout['largest'][0]:,} "
                     f"| {driver_text(layout['largest'])} | {len(unit_over)} |")

    # Every driver over its signal goes to the file, and the largest of each unit to the terminal
    header = ["", f"| Unit | Driver at `{SHIPPED}` | Signal | Loads "
              "| Largest of the signal at the layout build |", "|---|---|---|---:|---:|"]
    rows = [f"| `{unit}` | {row[1]} `{row[2]}` | {signal_text(row[3])} | {row[0]:,} "
            f"| {layout_loads if layout_loads else 'at most 10'} |"
            for unit, row, layout_loads in over] or ["| none | | | | |"]
    shown = []
    for item in args.units:
        unit = item.partition(":")[0]
        unit_rows = [row for row in rows if row.startswith(f"| `{unit}` ")]
        shown += unit_rows[:SHOWN_ROWS]
        if len(unit_rows) > SHOWN_ROWS and args.out:
            more = len(unit_rows) - SHOWN_ROWS
            shown.append(f"| `{unit}` | and {more} more in {args.out} | | | |")
    text = "\n".join(lines + header + rows)
    print("\n".join(lines + header + (shown if args.out and over else rows)))
    if args.out:
        args.out.write_text(text + "\n")
    for problem in problems:
        print(f"fanout: missing {problem}")
    if over:
        print(f"fanout: {len(over)} drivers at {SHIPPED} drive more loads than their signal does at "
              "the layout build")
    if problems or over:
        fail(f"{len(problems)} unit builds without figures, {len(over)} drivers over their signal")
    print(f"fanout: passed, {len(args.units)} units")


# Largest loads of every input port and the drivers of every output port, for syn/kw.sdc
def ports(args):
    for unit in args.units:
        data, reason = read_fanout(args.syn_dir / unit, unit, args.build)
        if data is None:
            fail(reason)
        print(f"| `{unit}` port | Largest loads of one bit | Largest pins on one bit's net "
              "| Largest pin capacitance of one bit's net (fF) | Driver kinds | Driving cells |")
        print("|---|---:|---:|---:|---|---|")
        for name, row in sorted(data["inputs"].items()):
            loads, bit, pins, pins_bit, farads, farads_bit = row
            print(f"| `{name}` | {loads} (`{bit}`) | {pins} (`{pins_bit}`) "
                  f"| {farads:.1f} (`{farads_bit}`) | | |")
        for name, (kinds, cells) in sorted(data["outputs"].items()):
            print(f"| `{name}` | | | | {kinds} | {cells} |")
        print()


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    hash_command = commands.add_parser("hash")
    hash_command.add_argument("unit")
    check_command = commands.add_parser("check")
    check_command.add_argument("unit_dir", type=Path)
    check_command.add_argument("unit")
    check_command.add_argument("build")
    table_command = commands.add_parser("table")
    table_command.add_argument("--syn-dir", required=True, type=Path)
    table_command.add_argument("--layout-dir", required=True, type=Path)
    table_command.add_argument("--out", type=Path)
    table_command.add_argument("units", nargs="+", help="unit:layout_build")
    ports_command = commands.add_parser("ports")
    ports_command.add_argument("--syn-dir", required=True, type=Path)
    ports_command.add_argument("--build", default=SHIPPED)
    ports_command.add_argument("units", nargs="+")
    args = parser.parse_args()

    if args.command == "hash":
        print(sources_hash(args.unit))
    elif args.command == "check":
        data, reason = read_fanout(args.unit_dir, args.unit, args.build)
        if data is None:
            print(f"fanout: {reason}")
            sys.exit(1)
    elif args.command == "ports":
        ports(args)
    else:
        table(args)


if __name__ == "__main__":
    main()
