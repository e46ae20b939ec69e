#!/usr/bin/env python3
# ============================================================================
# report.py : layout results of each unit, fails on any violation
# ============================================================================
import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
VARIANT = "base"


class ReportError(Exception):
    pass


# ----------------------------------------------------------------------------
# Report readers
# ----------------------------------------------------------------------------
def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text(errors="replace")


def section(text, title, path):
    # Sections are a title line between two rules, then the body up to the next rule
    pattern = re.compile(
        r"^=+\n[^\n]*" + re.escape(title) + r"\n-+\n(.*?)(?=^=+\n|\Z)",
        re.MULTILINE | re.DOTALL,
    )
    match = pattern.search(text)
    if match is None:
        raise ReportError(f"{path}: section '{title}' not found")
    return match.group(1).strip()


def number(body, pattern, path, what):
    match = re.search(pattern, body, re.MULTILINE)
    if match is None:
        raise ReportError(f"{path}: cannot parse {what} from '{body[:80]}'")
    return float(match.group(1))


def worst_path(body, path, kind):
    # One path is reported per path group, so the worst of them is taken
    paths = []
    for chunk in body.split("Startpoint:")[1:]:
        corner = re.search(r"^Corner: (\S+)$", chunk, re.MULTILINE)
        slack = re.search(r"^\s*(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)$", chunk, re.MULTILINE)
        if corner is None or slack is None:
            raise ReportError(f"{path}: cannot parse a {kind} path")
        paths.append((float(slack.group(1)), corner.group(1)))
    if not paths:
        raise ReportError(f"{path}: no {kind} path reported")
    return min(paths)


def clock_count(results):
    # The flow writes the SDC it timed beside the final database
    for name in ("6_final.sdc", "6_1_fill.sdc"):
        path = results / name
        if path.is_file():
            return len(re.findall(r"^create_clock\b", path.read_text(errors="replace"), re.MULTILINE))
    raise ReportError(f"missing report {results / '6_final.sdc'}")


def worst_crossing(body, path):
    # Crossings are the only paths under a maximum delay exception, which
    # places them in the path group "path delay"
    paths = []
    for chunk in body.split("Startpoint:")[1:]:
        if re.search(r"^Path Group: path delay$", chunk, re.MULTILINE) is None:
            continue
        corner = re.search(r"^Corner: (\S+)$", chunk, re.MULTILINE)
        slack = re.search(r"^\s*(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)$", chunk, re.MULTILINE)
        if corner is None or slack is None:
            raise ReportError(f"{path}: cannot parse a crossing path")
        paths.append((float(slack.group(1)), corner.group(1)))
    if not paths:
        raise ReportError(f"{path}: two or more clocks but no crossing path reported")
    return min(paths)


def elapsed_seconds(log_dir):
    total = 0.0
    logs = sorted(log_dir.glob("*.log"))
    if not logs:
        raise ReportError(f"no step logs in {log_dir}")
    for log in logs:
        for line in log.read_text(errors="replace").splitlines():
            if line.startswith("Elapsed time:"):
                match = re.match(r"Elapsed time: (?:(\d+):)?(\d+):([0-9.]+)\[h:\]min:sec", line)
                if match is None:
                    raise ReportError(f"{log}: cannot parse '{line}'")
                hours, minutes, seconds = match.groups()
                total += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
    return total


# ----------------------------------------------------------------------------
# One unit
# ----------------------------------------------------------------------------
def unit_result(work):
    unit = work.name
    reports = work / "reports" / PLATFORM / unit / VARIANT
    results = work / "results" / PLATFORM / unit / VARIANT
    logs = work / "logs" / PLATFORM / unit / VARIANT

    # Timing after fill with global-route parasitics
    finish_path = reports / "6_finish.rpt"
    finish = read_text(finish_path)
    tns = number(section(finish, "finish report_tns", finish_path),
                 r"^tns max (-?[0-9.]+)$", finish_path, "setup TNS")
    worst = number(section(finish, "finish report_worst_slack", finish_path),
                   r"^worst slack max (-?[0-9.]+)$", finish_path, "setup worst slack")
    setup_slack, setup_corner = worst_path(
        section(finish, "finish report_checks -path_delay max", finish_path), finish_path, "setup")
    hold_slack, hold_corner = worst_path(
        section(finish, "finish report_checks -path_delay min", finish_path), finish_path, "hold")
    crossing, crossing_corner = None, None
    if clock_count(results) > 1:
        crossing, crossing_corner = worst_crossing(
            section(finish, "finish report_checks -path_delay max", finish_path), finish_path)
    setup_count = number(section(finish, "finish setup_violation_count", finish_path),
                         r"^setup violation count (\d+)$", finish_path, "setup violations")
    hold_count = number(section(finish, "finish hold_violation_count", finish_path),
                        r"^hold violation count (\d+)$", finish_path, "hold violations")

    # Routing
    route_log_path = logs / "5_2_route.log"
    route_log = read_text(route_log_path)
    if "Design has unrouted nets" in route_log:
        raise ReportError(f"{route_log_path}: unrouted nets")
    counts = re.findall(r"Number of violations = (\d+)\.", route_log)
    if not counts:
        raise ReportError(f"{route_log_path}: no detailed-route violation count")
    drc = int(counts[-1])
    drc_listed = read_text(reports / "5_route_drc.rpt").count("violation type:")
    if drc_listed != drc:
        raise ReportError(f"{route_log_path}: {drc} violations logged, {drc_listed} listed")

    # Size
    metrics_path = logs / "6_report.json"
    metrics = json.loads(read_text(metrics_path))
    try:
        cells = int(metrics["finish__design__instance__count__stdcell"])
        macros = int(metrics["finish__design__instance__count__macros"])
        core_area = float(metrics["finish__design__core__area"])
        utilization = float(metrics["finish__design__instance__utilization"])
    except (KeyError, ValueError) as error:
        raise ReportError(f"{metrics_path}: {error}") from error

    failures = []
    if min(worst, setup_slack) < 0 or tns < 0 or setup_count > 0:
        failures.append(f"setup {setup_slack:.1f} ps at {setup_corner}")
    if crossing is not None and crossing < 0:
        failures.append(f"crossing {crossing:.1f} ps at {crossing_corner}")
    if hold_slack < 0 or hold_count > 0:
        failures.append(f"hold {hold_slack:.1f} ps at {hold_corner}")
    if drc > 0:
        failures.append(f"{drc} router DRC")

    return {
        "unit": unit,
        "cells": cells,
        "macros": macros,
        "core_area": core_area,
        "utilization": utilization,
        "wns": min(worst, setup_slack),
        "setup_corner": setup_corner,
        "tns": tns,
        "crossing": crossing,
        "crossing_corner": crossing_corner,
        "hold": hold_slack,
        "hold_corner": hold_corner,
        "drc": drc,
        "minutes": elapsed_seconds(logs) / 60,
        "failures": failures,
    }


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------
def main(work_dirs):
    header = (f"{'unit':<18} {'cells':>7} {'macros':>6} {'core um2':>9} {'util':>5} "
              f"{'setup WS':>12} {'TNS':>8} {'crossing WS':>12} {'hold WS':>12} {'DRC':>4} "
              f"{'min':>5}  result")
    print(header)
    print("-" * len(header))
    failed = False
    for work in work_dirs:
        path = Path(work)
        try:
            r = unit_result(path)
        except ReportError as error:
            print(f"{path.name:<18} FAIL {error}")
            failed = True
            continue
        verdict = "pass" if not r["failures"] else "FAIL " + ", ".join(r["failures"])
        if r["crossing"] is None:
            crossing = f"{'none':>8} {'':<3}"
        else:
            crossing = f"{r['crossing']:>8.1f} {r['crossing_corner']:<3}"
        failed |= bool(r["failures"])
        print(f"{r['unit']:<18} {r['cells']:>7} {r['macros']:>6} {r['core_area']:>9.0f} "
              f"{r['utilization'] * 100:>4.0f}% {r['wns']:>8.1f} {r['setup_corner']:<3} "
              f"{r['tns']:>8.1f} {crossing} {r['hold']:>8.1f} {r['hold_corner']:<3} {r['drc']:>4} "
              f"{r['minutes']:>5.0f}  {verdict}")
    return 1 if failed else 0


if __name__ == "__main__":
    if len(sys.argv) < 2:
        print("usage: report.py <unit build directory>...")
        sys.exit(2)
    sys.exit(main(sys.argv[1:]))
