#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : unit layout results and port budgets
# =============================================================================

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


def flow_dirs(unit_dir, unit):
    tail = Path("asap7") / unit / "base"
    return unit_dir / "logs" / tail, unit_dir / "reports" / tail


def read_json(path):
    try:
        return json.loads(path.read_text())
    except (OSError, ValueError):
        return {}


def slack_figures(report_dir, corner, check):
    """Worst slack and total negative slack, or None where the report is missing."""
    paths = report_dir / f"6_{corner}_{check}.rpt"
    failing = report_dir / f"6_{corner}_{check}_failing.rpt"
    if not paths.exists() or not failing.exists():
        return None
    slacks = [float(s) for s in re.findall(r"(-?\d+\.\d+)\s+slack", paths.read_text())]
    failed = [float(s) for s in re.findall(r"(-?\d+\.\d+)\s+\(VIOLATED\)", failing.read_text())]
    worst = min(slacks + failed) if slacks or failed else None
    return worst, sum(s for s in failed if s < 0)


def worst_path(report_dir, corner, check):
    """Start, end and slack of the path with the least slack."""
    path = report_dir / f"6_{corner}_{check}.rpt"
    if not path.exists():
        return None
    worst = None
    for text in path.read_text().split("Startpoint: ")[1:]:
        slack = re.search(r"(-?\d+\.\d+)\s+slack", text)
        end = re.search(r"Endpoint: (\S+)", text)
        if slack and end and (worst is None or float(slack.group(1)) < worst[2]):
            worst = (text.split()[0], end.group(1), float(slack.group(1)))
    return worst


def unit_result(unit_dir, unit):
    log_dir, report_dir = flow_dirs(unit_dir, unit)
    result = {"unit": unit}

    cells = re.search(r"(\d+) cells", (unit_dir / "syn" / "synth.log").read_text()
                      if (unit_dir / "syn" / "synth.log").exists() else "")
    result["synth_cells"] = int(cells.group(1)) if cells else None

    final = read_json(log_dir / "6_report.json")
    route = read_json(log_dir / "5_2_route.json")
    result["finished"] = bool(final)
    if final:
        result["cells"] = (final.get("finish__design__instance__count__stdcell", 0)
                           - final.get("finish__design__instance__count__class:tap_cell", 0)
                           + final.get("finish__design__instance__count__macros", 0))
        result["macros"] = final.get("finish__design__instance__count__macros", 0)
        result["area"] = final.get("finish__design__instance__area", 0)
    result["drc"] = route.get("detailedroute__route__drc_errors")

    routed = report_dir / "6_routed.rpt"
    found = re.search(r"unrouted nets (\d+)", routed.read_text()) if routed.exists() else None
    result["unrouted"] = int(found.group(1)) if found else None

    for corner in CORNERS:
        for check in CHECKS:
            figures = slack_figures(report_dir, corner, check)
            key = f"{corner}_{check}"
            result[key + "_wns"], result[key + "_tns"] = figures if figures else (None, None)
            result[key + "_path"] = worst_path(report_dir, corner, check)

    exit_file = unit_dir / "eq" / "exit"
    result["eq"] = int(exit_file.read_text()) if exit_file.exists() else None

    timing_met = all(result[f"{c}_{k}_wns"] is not None and result[f"{c}_{k}_wns"] >= 0
                     for c in CORNERS for k in CHECKS)
    result["signed_off"] = (result["finished"] and result["unrouted"] == 0
                            and result["drc"] == 0 and timing_met and result["eq"] == 0)
    return result


def cell(value, digits=1):
    if value is None:
        return "-"
    if isinstance(value, float):
        return f"{value:.{digits}f}"
    return str(value)


def row(result):
    eq = {None: "not run", 0: "equal", 1: "differ", 2: "no answer"}.get(result["eq"], f"exit {result['eq']}")
    fields = [result["unit"], cell(result.get("synth_cells")), cell(result.get("cells")),
              "yes" if result["unrouted"] == 0 else cell(result["unrouted"]), cell(result["drc"])]
    for corner in CORNERS:
        for check in CHECKS:
            key = f"{corner}_{check}"
            fields.append(f"{cell(result[key + '_wns'])}/{cell(result[key + '_tns'])}")
    fields += [eq, "yes" if result["signed_off"] else "no"]
    return fields


HEADER = ["unit", "synth cells", "layout cells", "routed", "DRC",
          "WC setup", "WC hold", "BC setup", "BC hold", "equivalence", "signed off"]


def print_table(results):
    rows = [HEADER] + [row(r) for r in results]
    widths = [max(len(r[i]) for r in rows) for i in range(len(HEADER))]
    for fields in rows:
        print("  ".join(f.ljust(w) for f, w in zip(fields, widths)))


# =============================================================================
# Port budgets
# =============================================================================

PERIOD = 2500.0
SETUP_MARGIN = 50.0
HOLD_MARGIN = 20.0


def port_times(path):
    """Earliest and latest time of each unit port over its bits, None where none is timed."""
    times = {}
    for line in path.read_text().splitlines():
        words = line.split(maxsplit=2)
        if len(words) < 2:
            continue
        pin, direction = words[0], words[1]
        text = words[2] if len(words) > 2 else ""
        instance, port = pin.split("/", 1)
        key = (instance[2:], re.sub(r"\[\d+\]$", "", port), direction)
        pairs = [(float(a), float(b)) for a, b in re.findall(r"(-?[\d.]+):(-?[\d.]+)", text)]
        old = times.get(key)
        if not pairs:
            times.setdefault(key, None)
            continue
        early = min(p[0] for p in pairs)
        late = max(p[1] for p in pairs) if direction == "input" else min(p[1] for p in pairs)
        if old:
            early = min(early, old[0])
            late = max(late, old[1]) if direction == "input" else min(late, old[1])
        times[key] = (early, late)
    return times


def budgets(budget_dir, out_file):
    late = port_times(budget_dir / "late.txt")
    early = port_times(budget_dir / "early.txt")
    if not late or not early:
        raise SystemExit("pnr_report: no unit pins in the timing of the block")
    lines = ["# Generated by make budgets (syn/budgets.tcl, syn/pnr_report.py) from the block netlist",
             "# unit\tport\tmax\tmin\treason"]
    for key in sorted(set(late) | set(early)):
        unit, port, direction = key
        if port in ("clk", "rst_n"):
            continue
        late_times, early_times = late.get(key), early.get(key)
        if late_times is None or early_times is None:
            reason = "no timed path in the block (constant or unread), block budget"
            max_delay, min_delay = 1000.0, 50.0
        elif direction == "input":
            max_delay, min_delay = late_times[1], early_times[0]
            reason = "latest arrival at the slow corner, earliest at the fast corner"
        else:
            max_delay = PERIOD - SETUP_MARGIN - late_times[1]
            min_delay = HOLD_MARGIN - early_times[0]
            reason = "setup required time at the slow corner, hold at the fast corner"
        lines.append(f"lv_{unit}\t{port}\t{max_delay:.0f}\t{min_delay:.0f}\t{reason}")
    out_file.write_text("\n".join(lines) + "\n")


def main(argv):
    command = argv[1]
    if command == "unit":
        unit_dir, unit = Path(argv[2]), argv[3]
        result = unit_result(unit_dir, unit)
        (unit_dir / "result.json").write_text(json.dumps(result, indent=1) + "\n")
        print_table([result])
        return 0 if result["signed_off"] else 1
    if command == "summary":
        build = Path(argv[2])
        results = [unit_result(build / unit, unit) for unit in argv[3:]]
        print_table(results)
        return 0 if all(r["signed_off"] for r in results) else 1
    if command == "paths":
        build = Path(argv[2])
        for unit in argv[3:]:
            result = unit_result(build / unit, unit)
            for corner in CORNERS:
                for check in CHECKS:
                    path = result[f"{corner}_{check}_path"]
                    if path:
                        print(f"{unit}  {corner} {check}  {path[0]} -> {path[1]}  {path[2]:.1f}")
        return 0
    if command == "budgets":
        budgets(Path(argv[2]), Path(argv[3]))
        return 0
    print(f"pnr_report: unknown command {command}")
    return 2


if __name__ == "__main__":
    sys.exit(main(sys.argv))
