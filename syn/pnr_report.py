"""Figures of one unit's layout from the flow's reports, or the table of every unit laid out."""
import glob
import json
import os
import re
import sys

COLUMNS = ["unit", "module", "attempt", "cells", "area_um2", "util_pct", "setup_wc_ps", "hold_wc_ps", "setup_bc_ps", "hold_bc_ps",
           "drc", "unrouted", "antenna", "power_mw", "result"]


def load_json(path):
    if not os.path.exists(path):
        sys.exit(f"missing report: {path}")
    with open(path) as handle:
        return json.load(handle)


def metric(data, key, path):
    if key not in data:
        sys.exit(f"{path}: no {key}")
    return data[key]


def read_text(path, default):
    if not os.path.exists(path):
        return default
    with open(path) as handle:
        return handle.read().strip() or default


def unit_report(pnr_dir):
    tag = os.path.basename(os.path.normpath(pnr_dir))
    logs = os.path.join(pnr_dir, "logs", "asap7", tag, "base")
    finish_path = os.path.join(logs, "6_report.json")
    route_path = os.path.join(logs, "5_2_route.json")
    sta_path = os.path.join(logs, "pnr_sta.log")
    finish = load_json(finish_path)
    route = load_json(route_path)
    if not os.path.exists(sta_path):
        sys.exit(f"missing report: {sta_path}")
    slack = {}
    unrouted = None
    with open(sta_path) as handle:
        for line in handle:
            match = re.match(r"^unrouted (\d+)$", line.strip())
            if match:
                unrouted = int(match.group(1))
            match = re.match(r"^slack (WC|BC) (setup|hold) (-?[0-9.]+(?:e[-+]?\d+)?)$", line.strip())
            if match:
                slack[(match.group(1), match.group(2))] = float(match.group(3))
    for corner in ("WC", "BC"):
        for check in ("setup", "hold"):
            if (corner, check) not in slack:
                sys.exit(f"{sta_path}: no {check} slack at {corner}")
    if unrouted is None:
        sys.exit(f"{sta_path}: no unrouted net count")
    drc = int(metric(route, "detailedroute__route__drc_errors", route_path))
    antenna = int(metric(route, "detailedroute__antenna__violating__nets", route_path))
    errors = int(metric(finish, "finish__flow__errors__count", finish_path))
    met = drc == 0 and unrouted == 0 and antenna == 0 and errors == 0 and min(slack.values()) >= 0
    row = {
        "unit": read_text(os.path.join(pnr_dir, "unit.txt"), tag),
        "module": read_text(os.path.join(pnr_dir, "synth", "top.txt"), "-"),
        "attempt": read_text(os.path.join(pnr_dir, "attempt.txt"), "1").split()[0],
        "cells": int(metric(finish, "finish__design__instance__count__stdcell", finish_path)),
        "area_um2": f"{float(metric(finish, 'finish__design__instance__area', finish_path)):.1f}",
        "util_pct": f"{100 * float(metric(finish, 'finish__design__instance__utilization', finish_path)):.1f}",
        "setup_wc_ps": f"{slack[('WC', 'setup')]:.1f}",
        "hold_wc_ps": f"{slack[('WC', 'hold')]:.1f}",
        "setup_bc_ps": f"{slack[('BC', 'setup')]:.1f}",
        "hold_bc_ps": f"{slack[('BC', 'hold')]:.1f}",
        "drc": drc,
        "unrouted": unrouted,
        "antenna": antenna,
        "power_mw": f"{1000 * float(metric(finish, 'finish__power__total', finish_path)):.3f}",
        "result": "met" if met else "missed",
    }
    line = "\t".join(str(row[column]) for column in COLUMNS)
    with open(os.path.join(pnr_dir, "report.txt"), "w") as handle:
        handle.write("\t".join(COLUMNS) + "\n" + line + "\n")
    print("\t".join(COLUMNS))
    print(line)
    return met


def table(list_path, pnr_root):
    """One line per attempt of every listed unit, with the state of those that have no figures."""
    sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
    from pnr_all import parse_list, unit_tag
    print("\t".join(COLUMNS))
    for unit, attempts in parse_list(list_path):
        for attempt in range(1, len(attempts) + 1):
            work = os.path.join(pnr_root, unit_tag(unit, attempt))
            path = os.path.join(work, "report.txt")
            if os.path.exists(path):
                with open(path) as handle:
                    lines = handle.read().splitlines()
                if len(lines) != 2 or lines[0] != "\t".join(COLUMNS):
                    sys.exit(f"{path}: not a unit report")
                print(lines[1])
                continue
            if not os.path.isdir(work):
                if attempt == 1:
                    print("\t".join([unit, "-", "1"] + ["-"] * (len(COLUMNS) - 4) + ["not run"]))
                continue
            state = read_text(os.path.join(work, "state.txt"), "stopped")
            cells = "-"
            stat = os.path.join(work, "synth", "stat.txt")
            if os.path.exists(stat):
                with open(stat) as handle:
                    match = re.search(r"^\s*(\d+)\s+\S+\s+cells$", handle.read(), re.M)
                if match:
                    cells = f"{match.group(1)} (synthesis)"
            module = read_text(os.path.join(work, "synth", "top.txt"), "-")
            print("\t".join([unit, module, str(attempt), cells] + ["-"] * (len(COLUMNS) - 5) + [state]))


def main():
    if sys.argv[1] == "--table":
        table(sys.argv[2], sys.argv[3])
        return
    if not unit_report(sys.argv[1]):
        sys.exit("layout misses its targets")


if __name__ == "__main__":
    main()
