#!/usr/bin/env python3
"""Figures of a finished layout, read from the flow's logs and reports."""

import json
import re
import sys
from pathlib import Path


def fail(message):
    sys.exit(f"pnr-report: {message}")


def read_lines(path):
    try:
        return path.read_text().splitlines()
    except OSError as error:
        fail(error)


def metrics(path, *keys):
    try:
        data = json.loads(path.read_text())
    except (OSError, ValueError) as error:
        fail(f"{path}: {error}")
    missing = [key for key in keys if key not in data]
    if missing:
        fail(f"{path}: no {', '.join(missing)}")
    return [data[key] for key in keys]


logs, reports = Path(sys.argv[1]), Path(sys.argv[2])

# Slack per corner
corners = reports / "6_corners.rpt"
lines = read_lines(corners)
if lines[:1] != ["corner check slack_ps endpoint"]:
    fail(f"{corners}: unexpected header")
slack = {}
for line in lines[1:]:
    match = re.fullmatch(r"(\w+) (setup|hold) (-?\d+\.\d) (\S+)", line)
    if not match:
        fail(f"{corners}: cannot parse '{line}'")
    slack[match[1], match[2]] = (float(match[3]), match[4])
checks = (("WC", "setup"), ("BC", "hold"), ("WC", "hold"), ("BC", "setup"))
for corner, check in checks:
    if (corner, check) not in slack:
        fail(f"{corners}: no {check} slack at {corner}")

# Area, DRC and antennas
area, utilization = metrics(logs / "6_report.json",
                            "finish__design__instance__area",
                            "finish__design__instance__utilization")
drc, antenna_nets = metrics(logs / "5_2_route.json",
                            "detailedroute__route__drc_errors",
                            "detailedroute__antenna__violating__nets")

# Time per stage
elapsed = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):(\d+)(?:\.\d+)?\[h:\]min:sec\..*"
                     r"Peak memory: (\d+)KB\.")
stages = []
required = ("1_2_yosys", "2_1_floorplan", "3_3_place_gp", "3_5_place_dp", "4_1_cts",
            "5_1_grt", "5_2_route", "6_report")
for stage in required:
    if not (logs / f"{stage}.log").is_file():
        fail(f"{logs}: no log of stage {stage}")
for log in sorted(logs.glob("*.log")):
    if log.name.endswith(".tmp.log"):
        fail(f"{log}: stage not finished")
    times = [line for line in read_lines(log) if "Elapsed time" in line]
    if len(times) != 1:
        fail(f"{log}: {len(times)} elapsed time lines")
    match = elapsed.search(times[0])
    if not match:
        fail(f"{log}: cannot parse '{times[0]}'")
    hours, minutes, seconds, peak = (int(group or 0) for group in match.groups())
    stages.append((log.stem, (hours * 60 + minutes) * 60 + seconds, peak // 1024))

for corner, check in checks:
    value, endpoint = slack[corner, check]
    print(f"{check} slack {corner}: {value:.1f} ps at {endpoint}")
print(f"cell area: {area:.1f} um2, utilization {100 * utilization:.1f}%")
print(f"routing DRC violations: {drc}, antenna violating nets: {antenna_nets}")
print("stage                          minutes  peak MB")
for stage, seconds, peak in stages:
    print(f"{stage:30} {seconds / 60:7.1f} {peak:8}")
print(f"{'total':30} {sum(stage[1] for stage in stages) / 60:7.1f}")

failed = [f"{check} at {corner}" for (corner, check), (value, _) in slack.items() if value < 0]
if drc != 0:
    failed.append("routing DRC")
if antenna_nets != 0:
    failed.append("antennas")
if failed:
    fail("fails " + ", ".join(failed))
print("pnr-report: passes")
