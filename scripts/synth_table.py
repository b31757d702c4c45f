#!/usr/bin/env python3
"""Synthesis results table"""

import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
PERIOD_PS = 2780
EDGES = [f"E{n}" for n in range(11)]
CROSSINGS = ["ingress_to_msgsplit", "cam_to_state_ram", "node_to_tree", "tree_to_align"]
DATAPATH = {"kw_ingress", "kw_msgsplit", "kw_extract", "kw_instcam", "kw_state", "kw_feature",
            "kw_binner", "kw_node", "kw_tree", "kw_align"}
TIME_LINE = re.compile(
    r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\. CPU time: user ([\d.]+) sys ([\d.]+)"
    r".*Peak memory: (\d+)KB\.")


def fail(message):
    print(f"synth: FAILED, {message}")
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"{path} is missing")
    return path.read_text()


# Sum the run time and the processor time and take the peak memory of the Yosys steps. The
# processor time includes ABC and does not grow when the machine is shared.
def yosys_usage(unit_dir, unit):
    seconds = 0.0
    cpu_seconds = 0.0
    peak_kb = 0
    logs = [unit_dir / "extract.time"] if unit != "kw_top" else []
    logs += [unit_dir / "logs/asap7" / unit / "base" / name
             for name in ("1_1_yosys_canonicalize.log", "1_2_yosys.log")]
    # A hierarchical netlist is flattened again for timing
    if (unit_dir / f"{unit}_flat.v").is_file():
        logs.append(unit_dir / "flatten.time")
    for log in logs:
        match = TIME_LINE.search(read(log))
        if not match:
            fail(f"no time line in {log}")
        hours, minutes, secs, user, system, kb = match.groups()
        seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
        cpu_seconds += float(user) + float(system)
        peak_kb = max(peak_kb, int(kb))
    return seconds, cpu_seconds, peak_kb


def unit_figures(unit_dir, unit):
    # The last count and area of the report cover the whole hierarchy
    stat = read(unit_dir / "reports/asap7" / unit / "base/synth_stat.txt")
    cells = list(re.finditer(r"^\s*(\d+)\s+[\d.E+-]*\s*cells$", stat, re.MULTILINE))
    area = list(re.finditer(r"Chip area for (?:top )?module '\\?\S+': ([\d.]+)", stat))
    counts = re.search(r"^synth: (\d+) flops, (\d+) RAM tiles$", read(unit_dir / "sta.log"),
                       re.MULTILINE)
    if not (cells and area and counts):
        fail(f"cell count, area or flop count not found for {unit}")
    seconds, cpu_seconds, peak_kb = yosys_usage(unit_dir, unit)
    return {
        "cells": int(cells[-1].group(1)),
        "area": float(area[-1].group(1)),
        "flops": int(counts.group(1)),
        "tiles": int(counts.group(2)),
        "seconds": seconds,
        "cpu_seconds": cpu_seconds,
        "peak_gb": peak_kb / 1024 / 1024,
    }


# Edges of each unit that must have a figure, from kw_stage_edges in syn/stages.tcl
def stage_edges():
    text = read(ROOT / "syn/stages.tcl")
    block = re.search(r"^set kw_stage_edges \{\n(.*?)^\}", text, re.MULTILINE | re.DOTALL)
    if not block:
        fail("no kw_stage_edges in syn/stages.tcl")
    edges = {}
    for line in block.group(1).splitlines():
        row = re.fullmatch(r"\s*(\w+) \{([E\d ]*)\}\s*", line)
        if not row:
            fail(f"unparsed line in kw_stage_edges of syn/stages.tcl: {line}")
        edges[row.group(1)] = row.group(2).split()
    return edges


# Read the groups that syn/sta.tcl wrote, one line each: group, pattern, slack and endpoint. Each
# group is announced by an expect line first, and a group without its figure fails the table, as
# does an edge of the unit with no group.
def unit_groups(unit_dir, unit, edges):
    groups = []
    expected = []
    path = unit_dir / "stages.txt"
    for line in read(path).splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[0] == "expect":
            expected.append((fields[1], fields[2]))
        elif len(fields) == 3 and fields[0] == "all":
            groups.append(("all", "", float(fields[1]), "", unit))
        elif len(fields) == 4 and (fields[0] in EDGES or fields[0] in CROSSINGS):
            groups.append((fields[0], fields[1], float(fields[2]), fields[3], unit))
        else:
            fail(f"unparsed line in {path}: {line}")
    if not any(g[0] == "all" for g in groups):
        fail(f"{path} is incomplete, the timing of {unit} stopped")
    reported = {(g[0], g[1]) for g in groups}
    for name, pattern in expected:
        if (name, pattern) not in reported:
            fail(f"group {name} {pattern} of {unit} has no figure")
    if unit not in edges:
        fail(f"{unit} is not listed in kw_stage_edges of syn/stages.tcl")
    for edge in edges[unit]:
        if not any(g[0] == edge for g in groups):
            fail(f"edge {edge} of {unit} has no figure in {path}")
    return groups


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--syn-dir", required=True, type=Path)
    parser.add_argument("--out", type=Path)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    figures = {}
    groups = []
    edges = stage_edges()
    for unit in args.units:
        unit_dir = args.syn_dir / unit
        figures[unit] = unit_figures(unit_dir, unit)
        groups += unit_groups(unit_dir, unit, edges)

    lines = ["| Unit | Cells | Flops | RAM tiles | Area (um2) | Worst slack (ps) | Yosys peak (GB) "
             "| Yosys time (s) | Yosys CPU (s) |",
             "|---|---:|---:|---:|---:|---:|---:|---:|---:|"]
    for unit in args.units:
        unit_wns = min(g[2] for g in groups if g[4] == unit and g[0] == "all")
        f = figures[unit]
        lines.append(f"| `{unit}` | {f['cells']:,} | {f['flops']:,} | {f['tiles']} "
                     f"| {f['area']:,.0f} | {unit_wns:.0f} | {f['peak_gb']:.1f} "
                     f"| {f['seconds']:.0f} | {f['cpu_seconds']:.0f} |")
    total = {key: sum(f[key] for f in figures.values())
             for key in ("cells", "flops", "tiles", "area", "seconds", "cpu_seconds")}
    peak = max(f["peak_gb"] for f in figures.values())
    lines.append(f"| total | {total['cells']:,} | {total['flops']:,} | {total['tiles']} "
                 f"| {total['area']:,.0f} | | {peak:.1f} | {total['seconds']:.0f} "
                 f"| {total['cpu_seconds']:.0f} |")

    # Worst group of each stage boundary and crossing over every unit
    lines += ["", f"| Boundary | Worst setup slack (ps) at {PERIOD_PS} ps | Unit | Endpoint |",
              "|---|---:|---|---|"]
    missing = []
    for name in EDGES + CROSSINGS:
        rows = [g for g in groups if g[0] == name]
        if not rows:
            missing.append(name)
            continue
        worst = min(rows, key=lambda g: g[2])
        lines.append(f"| {name} | {worst[2]:.0f} | `{worst[4]}` | `{worst[3]}` |")

    table = "\n".join(lines)
    print(table)
    if args.out:
        args.out.write_text(table + "\n")
    # A boundary that no unit reported is a failure only when every unit of the design was read
    if missing and set(args.units) >= DATAPATH:
        fail(f"no group for {', '.join(missing)}")
    if missing:
        print(f"synth: {', '.join(missing)} not reported, because their units were not read")


if __name__ == "__main__":
    main()
