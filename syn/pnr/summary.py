#!/usr/bin/env python3
"""Checks one routed unit against the sign-off rules and prints its results row.

Usage: summary.py UNIT WORK_DIR LOG_DIR RESULTS_DIR

WORK_DIR holds the synthesis statistics, the start time of the run and the
slack file written by report.tcl, LOG_DIR the flow's logs and metrics and
RESULTS_DIR its layouts. Any missing figure fails the unit, as do a router
DRC or antenna violation, an unrouted net, negative slack of any check
(recovery and removal included), a reset pin left untimed and a missing GDS.
"""

import json
import pathlib
import re
import sys
import time


# checks of the slack file; the release checks time the rising edge of rst_ni,
# as recovery and removal at reset pins and as setup and hold where it is logic
CHECKS = ("setup", "hold", "recovery", "removal", "release_setup", "release_hold")


def step_seconds(log):
    """Wall time of one flow step, as its log gives it at the end."""
    if not log.is_file():
        return None
    times = re.findall(r"^Elapsed time: ([\d:.]+)\[h:\]min:sec", log.read_text(errors="replace"), re.M)
    if not times:
        return None
    seconds = 0.0
    for part in times[-1].split(":"):
        seconds = seconds * 60 + float(part)
    return seconds


def read_metrics(path):
    if not path.is_file():
        return None
    with path.open() as handle:
        return json.load(handle)


def main():
    unit = sys.argv[1]
    work, logs, results = (pathlib.Path(argument) for argument in sys.argv[2:5])
    failures = []
    row = {"unit": unit}

    # synthesized size
    stat = work / f"{unit}_synth.v.stat"
    match = None
    if stat.is_file():
        match = re.search(r"^\s*(\d+)\s+([\d.]+)\s+cells\s*$", stat.read_text(), re.M)
    if match:
        row["synth_cells"] = int(match.group(1))
    else:
        failures.append(f"no cell count in {stat.name}")

    # routed size and router violations
    route = read_metrics(logs / "5_2_route.json")
    finish = read_metrics(logs / "6_report.json")
    if route is None or finish is None:
        failures.append("the flow did not reach its final report")
    else:
        try:
            row["cells"] = (finish["finish__design__instance__count__stdcell"]
                            - finish.get("finish__design__instance__count__class:tap_cell", 0))
            row["macros"] = finish["finish__design__instance__count__macros"]
            row["area"] = finish["finish__design__instance__area"]
            row["drc"] = route["detailedroute__route__drc_errors"]
            row["antenna"] = route["detailedroute__antenna__violating__nets"]
        except KeyError as missing:
            failures.append(f"metric {missing} missing")
        if row.get("drc", 0) != 0:
            failures.append(f"{row['drc']} router DRC violations")
        if row.get("antenna", 0) != 0:
            failures.append(f"{row['antenna']} nets with antenna violations")
    if not (results / "6_final.gds").is_file():
        failures.append("no merged GDS")

    # wall time of the whole run and of the detailed route with its repairs
    started = work / "started"
    if started.is_file() and started.read_text().strip().isdigit():
        row["wall_s"] = int(time.time()) - int(started.read_text())
    else:
        failures.append("no start time of the run")
    route_seconds = step_seconds(logs / "5_2_route.log")
    if route_seconds is None:
        failures.append("no wall time in the detailed route's log")
    else:
        row["route_s"] = round(route_seconds)

    # slack per corner and unrouted nets
    slack_file = work / "slack.txt"
    figures = {}
    if slack_file.is_file():
        for line in slack_file.read_text().splitlines():
            fields = line.split()
            if len(fields) == 3 and fields[1] in CHECKS:
                figures[f"{fields[0]} {fields[1]}"] = None if fields[2] == "none" else float(fields[2])
            elif len(fields) == 4 and fields[1] == "latency":
                row[f"{fields[0]} latency"] = f"{float(fields[2]):.1f}/{float(fields[3]):.1f}"
            elif len(fields) == 2 and fields[0] == "unrouted":
                row["unrouted"] = int(fields[1])
            elif len(fields) == 3 and fields[0] == "reset_pins":
                row["reset_pins"] = f"{fields[1]}/{fields[2]}"
                if fields[1] != fields[2]:
                    failures.append(f"{fields[1]} of {fields[2]} reset pins timed")
            else:
                failures.append(f"unparsed line in slack file: {line!r}")
    for corner in ("WC", "BC"):
        if f"{corner} latency" not in row:
            failures.append(f"no {corner} clock latency")
        for check in CHECKS:
            key = f"{corner} {check}"
            if key not in figures:
                failures.append(f"no {key} slack")
            elif figures[key] is None:
                # only where the reset gates logic
                if check not in ("release_setup", "release_hold"):
                    failures.append(f"no {key} path")
            elif figures[key] < 0:
                failures.append(f"{key} slack {figures[key]:.1f} ps")
    if "reset_pins" not in row:
        failures.append("no reset pin count")
    if "unrouted" not in row:
        failures.append("no unrouted-net count")
    elif row["unrouted"] != 0:
        failures.append(f"{row['unrouted']} unrouted nets")

    def shown(key, form="{}"):
        value = row.get(key, figures.get(key))
        return "-" if value is None else form.format(value)

    line = " ".join([
        unit,
        f"synth_cells={shown('synth_cells')}",
        f"cells={shown('cells')}",
        f"macros={shown('macros')}",
        f"area_um2={shown('area', '{:.0f}')}",
        f"wc_setup_ps={shown('WC setup', '{:.1f}')}",
        f"wc_hold_ps={shown('WC hold', '{:.1f}')}",
        f"bc_setup_ps={shown('BC setup', '{:.1f}')}",
        f"bc_hold_ps={shown('BC hold', '{:.1f}')}",
        f"wc_recovery_ps={shown('WC recovery', '{:.1f}')}",
        f"wc_removal_ps={shown('WC removal', '{:.1f}')}",
        f"bc_recovery_ps={shown('BC recovery', '{:.1f}')}",
        f"bc_removal_ps={shown('BC removal', '{:.1f}')}",
        f"wc_release_ps={shown('WC release_setup', '{:.1f}')}/{shown('WC release_hold', '{:.1f}')}",
        f"bc_release_ps={shown('BC release_setup', '{:.1f}')}/{shown('BC release_hold', '{:.1f}')}",
        f"wc_latency_ps={shown('WC latency')}",
        f"bc_latency_ps={shown('BC latency')}",
        f"reset_pins={shown('reset_pins')}",
        f"drc={shown('drc')}",
        f"antenna={shown('antenna')}",
        f"unrouted={shown('unrouted')}",
        f"wall_s={shown('wall_s')}",
        f"route_s={shown('route_s')}",
        "result=" + ("pass" if not failures else "FAIL"),
    ])
    (work / "summary.txt").write_text(line + "\n" + "".join(f"  {text}\n" for text in failures))
    print(line)
    for text in failures:
        print(f"  {text}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
