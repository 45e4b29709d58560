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
STEPS = ("synth", "layout", "eq")

# Lines of an endpoint report that carry no endpoint
END_REPORT_TEXT = re.compile(r"^(\s*|-+|No paths found\.|[\w/]+ group \S+|\s*Required\s+Actual"
                             r"|Endpoint\s+Delay\s+Delay\s+Slack)$")
END_REPORT_ROW = re.compile(r"^\S+ .*\s(-?\d+\.\d+)\s+\((MET|VIOLATED)\)$")


class Figures:
    """Figures of one unit, with a note for each that could not be read."""

    def __init__(self, unit):
        self.values = {"unit": unit}
        self.missing = []

    def set(self, key, value, what):
        self.values[key] = value
        if value is None:
            self.missing.append(what)


def flow_dirs(unit_dir, unit):
    tail = Path("asap7") / unit / "base"
    return unit_dir / "logs" / tail, unit_dir / "reports" / tail


def read_text(path):
    try:
        return path.read_text()
    except OSError:
        return None


def read_json(path):
    text = read_text(path)
    try:
        return json.loads(text) if text is not None else None
    except ValueError:
        return None


def number(text, pattern, kind=int):
    found = re.search(pattern, text, re.M) if text is not None else None
    return kind(found.group(1)) if found else None


def slack_figures(report_dir, corner, check):
    """Worst slack and total negative slack, None for either that cannot be read."""
    paths = read_text(report_dir / f"6_{corner}_{check}.rpt")
    failing = read_text(report_dir / f"6_{corner}_{check}_failing.rpt")
    worst = total = None

    # Every path of the report must end in its slack
    if paths is not None:
        slacks = [float(s) for s in re.findall(r"(-?\d+\.\d+)\s+slack \((?:MET|VIOLATED)\)", paths)]
        if slacks and len(slacks) == paths.count("Startpoint: "):
            worst = min(slacks)

    # Every line of the endpoint report is a header or an endpoint
    if failing is not None:
        ends = []
        for line in failing.splitlines():
            row = END_REPORT_ROW.match(line)
            if row:
                ends.append(float(row.group(1)))
            elif not END_REPORT_TEXT.match(line):
                ends = None
                break
        if ends is not None:
            total = sum(s for s in ends if s < 0)
            if worst is not None and ends:
                worst = min([worst] + ends)
            if worst is not None and worst < 0 and not ends:
                total = None
    return worst, total


def worst_path(report_dir, corner, check):
    """Start, end and slack of the path with the least slack."""
    text = read_text(report_dir / f"6_{corner}_{check}.rpt")
    if text is None:
        return None
    worst = None
    for path in text.split("Startpoint: ")[1:]:
        slack = re.search(r"(-?\d+\.\d+)\s+slack", path)
        end = re.search(r"Endpoint: (\S+)", path)
        if slack and end and (worst is None or float(slack.group(1)) < worst[2]):
            worst = (path.split()[0], end.group(1), float(slack.group(1)))
    return worst


def step_times(unit_dir):
    """Wall seconds of each step of make pnr-unit."""
    times = {}
    for line in (read_text(unit_dir / "times.txt") or "").splitlines():
        words = line.split()
        if len(words) == 2 and words[0] in STEPS and words[1].isdigit():
            times[words[0]] = int(words[1])
    return times


def layout_memory(log_dir):
    """Peak memory in MB over the steps of the layout."""
    peaks = []
    for log in sorted(log_dir.glob("*.log")):
        peaks += [int(k) for k in re.findall(r"Peak memory: (\d+)KB", read_text(log) or "")]
    return max(peaks) // 1024 if peaks else None


def unit_result(unit_dir, unit):
    log_dir, report_dir = flow_dirs(unit_dir, unit)
    figures = Figures(unit)

    # Cells
    synthesis = read_text(unit_dir / "syn" / "results.rpt")
    figures.set("synth_cells", number(synthesis, r"^cells (\d+)$"), "synthesis cells (syn/results.rpt)")
    figures.set("synth_memory", number(synthesis, r"^peak memory (\d+) MB$"),
                "synthesis peak memory (syn/results.rpt)")
    final = read_json(log_dir / "6_report.json")
    figures.values["finished"] = final is not None
    keys = ("finish__design__instance__count__stdcell",
            "finish__design__instance__count__class:tap_cell",
            "finish__design__instance__count__macros")
    counts = [final.get(k) for k in keys] if final else [None]
    if all(isinstance(c, int) for c in counts):
        figures.set("cells", counts[0] - counts[1] + counts[2], "")
        figures.set("macros", counts[2], "")
    else:
        figures.set("cells", None, "layout cells (6_report.json)")
        figures.values["macros"] = None

    # Routing
    route = read_json(log_dir / "5_2_route.json") or {}
    drc = route.get("detailedroute__route__drc_errors")
    figures.set("drc", drc if isinstance(drc, int) else None, "DRC count (5_2_route.json)")
    routed = read_text(report_dir / "6_routed.rpt")
    nets = number(routed, r"^signal nets (\d+)$")
    unrouted = number(routed, r"^unrouted nets (\d+)$")
    figures.set("unrouted", unrouted if nets else None, "unrouted nets (6_routed.rpt)")

    # Slack
    for corner in CORNERS:
        for check in CHECKS:
            key = f"{corner}_{check}"
            worst, total = slack_figures(report_dir, corner, check)
            figures.set(key + "_wns", worst, f"{corner} {check} worst slack (6_{key}.rpt)")
            figures.set(key + "_tns", total, f"{corner} {check} total negative slack (6_{key}_failing.rpt)")
            figures.values[key + "_path"] = worst_path(report_dir, corner, check)

    # Tree span against the credit of the block-port budgets
    clock = read_text(report_dir / "6_port_clock.rpt")
    spans = [float(late) - float(early) for early, late in re.findall(
        r"^\w+ clk_io source latency (-?[\d.]+) early (-?[\d.]+) late$", clock or "", re.M)]
    figures.set("span", round(min(spans), 1) if len(spans) == len(CORNERS) else None,
                "tree span (6_port_clock.rpt)")
    credit = TREE_SPAN.get(unit.removeprefix("lv_"), 0.0)
    span_met = figures.values["span"] is not None and figures.values["span"] >= credit
    if figures.values["span"] is not None and not span_met:
        figures.missing.append(f"tree span of {credit:.0f} credited to the block ports "
                               f"(layout {figures.values['span']:.1f})")

    # Equivalence
    verdict = (read_text(unit_dir / "eq" / "exit") or "").strip()
    figures.set("eq", int(verdict) if verdict.isdigit() else None, "equivalence verdict (eq/exit)")

    # Cost
    times = step_times(unit_dir)
    for step in STEPS:
        figures.set(f"{step}_seconds", times.get(step), f"{step} run time (times.txt)")
    figures.set("layout_memory", layout_memory(log_dir), "layout peak memory (flow logs)")

    result = figures.values
    result["missing"] = figures.missing
    timing_met = all(result[f"{c}_{k}_wns"] is not None and result[f"{c}_{k}_wns"] >= 0
                     and result[f"{c}_{k}_tns"] == 0 for c in CORNERS for k in CHECKS)
    result["signed_off"] = (result["finished"] and result["unrouted"] == 0
                            and result["drc"] == 0 and timing_met and span_met and result["eq"] == 0)
    return result


def cell(value, digits=1):
    if value is None:
        return "-"
    if isinstance(value, float):
        return f"{value:.{digits}f}"
    return str(value)


EQ_WORDS = {0: "equal", 1: "differ", 2: "no answer", 3: "netlist refused", 4: "job refused",
            5: "not run"}


def row(result):
    eq = "-" if result["eq"] is None else EQ_WORDS.get(result["eq"], f"exit {result['eq']}")
    fields = [result["unit"], cell(result["synth_cells"]), cell(result["cells"]),
              "yes" if result["unrouted"] == 0 else cell(result["unrouted"]), cell(result["drc"])]
    for corner in CORNERS:
        for check in CHECKS:
            key = f"{corner}_{check}"
            fields.append(f"{cell(result[key + '_wns'])}/{cell(result[key + '_tns'])}")
    fields.append("/".join(cell(result[f"{step}_seconds"]) for step in STEPS))
    memory = [m for m in (result["synth_memory"], result["layout_memory"]) if m is not None]
    fields.append(cell(max(memory)) if len(memory) == 2 else "-")
    fields += [eq, "yes" if result["signed_off"] else "no"]
    return fields


HEADER = ["unit", "synth cells", "layout cells", "routed", "DRC",
          "WC setup", "WC hold", "BC setup", "BC hold", "time s", "peak MB",
          "equivalence", "signed off"]


def print_table(results):
    rows = [HEADER] + [row(r) for r in results]
    widths = [max(len(r[i]) for r in rows) for i in range(len(HEADER))]
    for fields in rows:
        print("  ".join(f.ljust(w) for f, w in zip(fields, widths)).rstrip())
    for result in results:
        for what in result["missing"]:
            print(f"pnr_report: {result['unit']}: no {what}", file=sys.stderr)


def passed(result):
    return result["signed_off"] and not result["missing"]


# =============================================================================
# Port budgets
# =============================================================================

PERIOD = 2500.0
SETUP_MARGIN = 50.0
HOLD_MARGIN = 20.0
BLOCK_MAX = 1000.0
BLOCK_MIN = 50.0

# Latest less earliest register clock of any unit tree in the assembled block, which the
# block ports count from at its earliest
TREE_SPREAD = 100.0

# Tree span credited to a unit, at most its latest less its earliest register clock at either
# corner. A layout counts block-port delays from the earliest register clock of its own tree,
# and the balanced block puts the latest at the block's latest, so the unit's own span lies
# inside the spread and is taken off it. The unit report checks the span of the layout, and
# the assembled timing checks the earliest clock of each unit against its share.
TREE_SPAN = {"ftq": 25.0}


def unit_spread(unit):
    """Tree spread that the block ports of one unit are budgeted with."""
    return TREE_SPREAD - TREE_SPAN.get(unit, 0.0)


BIT_SPREAD = 25.0

REASONS = {
    ("unit", "input"): "arrival plus the producer's share of the setup slack at SS, "
                       "arrival less half the hold slack at FF",
    ("unit", "output"): "required time less the consumer's share of the setup slack at SS, "
                        "arrival less half the hold slack at FF",
    ("block", "input"): "block port, latest arrival at SS, earliest at FF less the tree spread",
    ("block", "output"): "block port, setup required time at SS less the tree spread, "
                         "hold at FF",
}


def pin_times(path):
    """Edge, arrival and required time of each unit pin, keyed by unit, port, bit and direction."""
    times = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) < 3 or words[2] not in ("unit", "block"):
            raise SystemExit(f"pnr_report: unreadable pin line in {path}: {line}")
        pin, direction, edge = words[:3]
        instance, name = pin.split("/", 1)
        match = re.fullmatch(r"(.*)\[(\d+)\]", name)
        port, bit = (match.group(1), int(match.group(2))) if match else (name, None)
        key = (instance[2:], port, bit, direction)
        if len(words) == 5:
            times[key] = (edge, float(words[3]), float(words[4]))
        elif len(words) == 3:
            times[key] = (edge, None, None)
        else:
            raise SystemExit(f"pnr_report: unreadable pin line in {path}: {line}")
    return times


def delays(unit, direction, edge, late, early):
    """Maximum and minimum port delay of one pin.

    Setup: the net is budgeted at the point T, which gives each side half the slack in
    proportion to its delay and a quarter evenly. The proportional point divides the cycle
    less the margin in the same ratio as the block divides the delay before and after the
    net. Both points, and so T, grow along any path at least as fast as the delay, so a
    feed-through unit gets its share too.
    Hold: both sides take the midpoint of the earliest arrival and the hold required time.
    The producer must not be earlier, and the consumer assumes no earlier arrival.
    A block port keeps its budget, and its partner unit takes the whole slack and the spread
    of the unit trees less the span of its own tree."""
    cycle = PERIOD - SETUP_MARGIN
    arrival, required = late
    earliest, hold = early
    if edge == "block":
        spread = unit_spread(unit)
        if direction == "input":
            return arrival, earliest - spread
        return cycle - required + spread, HOLD_MARGIN - hold
    after = cycle - required
    total = arrival + after
    scaled = cycle * arrival / total if total > 0 else arrival
    point = (scaled + (arrival + required) / 2) / 2
    middle = (earliest + hold) / 2
    if direction == "input":
        return point, middle
    return cycle - point, HOLD_MARGIN - middle


def budgets(budget_dir, out_file):
    late = pin_times(budget_dir / "late.txt")
    early = pin_times(budget_dir / "early.txt")
    if not late or not early:
        raise SystemExit("pnr_report: no unit pins in the timing of the block")

    # Delays of the timed bits of each port
    ports = {}
    units = set()
    for key in set(late) | set(early):
        unit, port, bit, direction = key
        units.add(unit)
        if port in ("clk", "rst_n"):
            continue
        late_pin = late.get(key, (None, None, None))
        early_pin = early.get(key, (None, None, None))
        if late_pin[0] is not None and early_pin[0] is not None and late_pin[0] != early_pin[0]:
            raise SystemExit(f"pnr_report: {unit} {port} is on a block port at one corner only")
        edge = late_pin[0] or early_pin[0]
        entry = ports.setdefault((unit, port, direction), {"edge": edge, "bits": {}})
        if edge == "block":
            entry["edge"] = "block"
        if None not in late_pin[1:] and None not in early_pin[1:]:
            entry["bits"][bit] = delays(unit, direction, edge, late_pin[1:], early_pin[1:])

    lines = ["# Generated by make budgets (syn/budgets.tcl, syn/pnr_report.py) from the block netlist",
             "# unit\tport\tmax\tmin\treason"]
    for unit in sorted(units):
        lines.append(f"lv_{unit}\trst_n\t{BLOCK_MAX:.0f}\t{BLOCK_MIN - unit_spread(unit):.0f}\t"
                     "block reset port, earliest at FF less the tree spread")
    for (unit, port, direction), entry in sorted(ports.items()):
        bits = entry["bits"]
        if not bits:
            lines.append(f"lv_{unit}\t{port}\t1000\t50\t"
                         "no timed path in the block (constant or unread), block budget")
            continue
        # The bits of one port may differ in edge, and a port with a bit on a block port
        # is named by the block rule
        reason = REASONS[(entry["edge"], direction)]
        max_delay = max(d[0] for d in bits.values())
        min_delay = min(d[1] for d in bits.values())
        lines.append(f"lv_{unit}\t{port}\t{max_delay:.0f}\t{min_delay:.0f}\t{reason}")

        # A bit far from the worst of its port gets its own row after the port row, so
        # that one late bit does not hold every other bit of a bus to its budget
        for bit in sorted(b for b in bits if b is not None):
            bit_max, bit_min = bits[bit]
            if max_delay - bit_max > BIT_SPREAD or bit_min - min_delay > BIT_SPREAD:
                lines.append(f"lv_{unit}\t{port}[{bit}]\t{bit_max:.0f}\t{bit_min:.0f}\t"
                             "this bit alone, as its port")
    out_file.write_text("\n".join(lines) + "\n")


# =============================================================================
# Assembled unit layouts
# =============================================================================

BLOCK_SECTIONS = ("parasitics", "clock", "setup", "setup failing", "hold", "hold failing",
                  "recovery", "recovery failing", "removal", "removal failing",
                  "crossing setup", "crossing hold", "end")
BLOCK_CHECKS = (("setup", "max"), ("hold", "min"), ("recovery", "max"), ("removal", "min"))
PATH_LINE = re.compile(r"^\s*(-?\d+\.\d+)\s+(-?\d+\.\d+)\s+[\^v]\s+(\S+)")


def verilog_number(text):
    """Value of a Verilog integer such as 8 or 32'sh00000008."""
    found = re.fullmatch(r"(?:\d*'s?([bodh]))?([0-9a-fA-F_]+)", text.strip())
    if not found:
        return None
    base = {"b": 2, "o": 8, "d": 10, "h": 16, None: 10}[found.group(1)]
    return int(found.group(2).replace("_", ""), base)


def block_top(netlist, out_file, unit_files):
    """Block top netlist without instance parameters, each checked against the unit default.

    The timer reads no parameters, and every unit is laid out with its defaults, so the
    block must give exactly those values."""
    defaults = {}
    for path in unit_files:
        text = read_text(Path(path))
        module = number(text, r"^\s*module\s+(\w+)", str)
        if text is None or module is None:
            raise SystemExit(f"pnr_report: no unit module in {path}")
        defaults[module] = {name: verilog_number(value) for name, value in
                            re.findall(r"\bparameter\s+(\w+)\s*=\s*([^;,\s]+)\s*;", text)}

    def strip(match):
        indent, module, assignments, rest = match.groups()
        for name, value in re.findall(r"\.(\w+)\(([^)]*)\)", assignments):
            given = verilog_number(value)
            default = defaults.get(module, {}).get(name)
            if given is None or default is None or given != default:
                raise SystemExit(f"pnr_report: {module} is given {name} = {value} in the block, "
                                 f"but laid out with {default}")
        return f"{indent}{module} {rest}"

    text = read_text(Path(netlist))
    if text is None:
        raise SystemExit(f"pnr_report: no block top netlist {netlist}")
    text = re.sub(r"^(\s*)(\w+)\s+#\((.*?)\)\s+(\w+\s*\()", strip, text, flags=re.M | re.S)
    if "#(" in text:
        raise SystemExit("pnr_report: parameters left in the block top netlist")
    Path(out_file).write_text(text)


def block_sections(text):
    """Sections of a block report by name, in order."""
    sections = {}
    name = None
    for line in text.splitlines():
        if line.startswith("== "):
            name = line[3:].strip()
            sections[name] = []
        elif name is not None:
            sections[name].append(line)
    return {k: "\n".join(v) for k, v in sections.items()}


def path_reports(text):
    """Start, end, slack and the delay of the data path by unit of each full path report."""
    paths = []
    for chunk in text.split("Startpoint: ")[1:]:
        start = chunk.split()[0]
        end = re.search(r"Endpoint: (\S+)", chunk)
        slack = re.search(r"(-?\d+\.\d+)\s+slack \((?:MET|VIOLATED)\)", chunk)
        if not end or not slack:
            return None
        shares = {}
        arrival, _, required = chunk.partition("data arrival time")
        capture = re.search(r"^\s*(-?\d+\.\d+)\s+-?\d+\.\d+\s+clock network delay", required, re.M)
        for line in arrival.splitlines():
            row = PATH_LINE.match(line)
            if row:
                where = row.group(3).split("/")[0] if "/" in row.group(3) else "port"
                shares[where] = shares.get(where, 0.0) + float(row.group(1))
            elif "clock network delay" in line:
                shares["launch clock"] = shares.get("launch clock", 0.0) + float(line.split()[0])
            elif "input external delay" in line:
                shares["port"] = shares.get("port", 0.0) + float(line.split()[0])
        paths.append({"start": start, "end": end.group(1), "slack": float(slack.group(1)),
                      "shares": {k: round(v, 1) for k, v in shares.items() if v},
                      "capture_clock": float(capture.group(1)) if capture else None})
    return paths


def end_list(text):
    """Slacks of an endpoint report, None when a line is neither header nor endpoint."""
    ends = []
    for line in text.splitlines():
        row = END_REPORT_ROW.match(line)
        if row:
            ends.append(float(row.group(1)))
        elif not END_REPORT_TEXT.match(line):
            return None
    return ends


def owner(pin):
    return pin.split("/")[0] if "/" in pin else "port"


def block_corner(block_dir, corner, units):
    """Figures of one corner, with a note for each part that is missing or unread."""
    result = {"corner": corner, "missing": [], "failing": []}
    text = read_text(block_dir / f"{corner}.rpt")
    if text is None:
        result["missing"].append(f"report {corner}.rpt")
        return result
    sections = block_sections(text)
    for name in (f"block {corner}",) + BLOCK_SECTIONS:
        if name not in sections:
            result["missing"].append(f"section {name}")
    if result["missing"]:
        return result

    # Every unit read with its routed netlist and parasitics, once
    listed = {}
    for line in sections[f"block {corner}"].splitlines():
        words = line.split()
        if len(words) >= 3 and words[0] == "unit":
            listed[words[1]] = words[2:]
    for unit in units:
        words = listed.get(unit)
        if not words or len(words) != 4 or words[1] != "read":
            result["missing"].append(f"layout of {unit} ({' '.join(words or ['not listed'])})")

    parasitics = sections["parasitics"]
    inside = number(parasitics, r"^unannotated drivers in unit layouts (\d+)$")
    result["unannotated"] = number(parasitics, r"^unannotated drivers (\d+)$")
    result["partial"] = number(parasitics, r"^partially annotated drivers (\d+)$")
    if inside is None or result["unannotated"] is None or result["partial"] is None:
        result["missing"].append("parasitic annotation counts")
    elif inside:
        result["missing"].append(f"parasitics of {inside} drivers in the unit layouts")
    result["latency"] = re.findall(r"^clk latency (-?[\d.]+) early (-?[\d.]+) late$",
                                   sections["clock"], re.M)
    result["clock"] = number(sections["clock"], r"^clock (\w+)$", str)
    result["trees"] = {inst: (float(low), float(high), float(delay)) for inst, low, high, delay in
                       re.findall(r"^tree (\S+) (-?[\d.]+) early (-?[\d.]+) late (-?[\d.]+) root delay$",
                                  sections["clock"], re.M)}
    if not result["latency"] or not result["trees"] or not result["clock"]:
        result["missing"].append("clock latency")
    else:
        # The unit budgets of the block ports hold only within this spread
        early, late = (float(t) for t in result["latency"][0])
        result["spread"] = round(late - early, 1)
        if result["spread"] > TREE_SPREAD:
            result["failing"].append(f"clock spread {result['spread']:.1f} over the budget of "
                                     f"{TREE_SPREAD:.0f}")

        # A unit credited with its tree span must start within its own share of the spread
        for instance, (low, _, _) in result["trees"].items():
            spread = unit_spread(instance.removeprefix("u_"))
            if low - early > spread:
                result["failing"].append(f"earliest clock of {instance} {low - early:.1f} after "
                                         f"the block's, over the budget of {spread:.0f}")

    # Worst and total negative slack of each check
    for check, _ in BLOCK_CHECKS:
        paths = path_reports(sections[check])
        ends = end_list(sections[f"{check} failing"])
        if not paths or ends is None:
            result["missing"].append(f"{check} paths")
            continue
        worst = min([p["slack"] for p in paths] + ends)
        total = sum(e for e in ends if e < 0)
        if check in ("setup", "hold"):
            stated = number(sections[check], r"^worst slack (-?\d+\.\d+)$", float)
            stated_total = number(sections[check], r"^total negative slack (-?\d+\.\d+)$", float)
            if stated is None or stated_total is None:
                result["missing"].append(f"{check} worst and total slack")
                continue
            worst, total = min(worst, stated), min(total, stated_total)
        if check in ("recovery", "removal") and not number(sections[check], r"^reset pins (\d+)$"):
            result["missing"].append(f"{check} pins")
        if worst < 0 and not ends and total == 0:
            result["missing"].append(f"{check} failing endpoints")
        result[check] = {"worst": worst, "total": round(total, 1), "path": min(paths, key=lambda p: p["slack"])}
        if worst < 0:
            result["failing"].append(f"{check} {worst:.1f}")

    # Paths from one unit into another
    for check in ("setup", "hold"):
        crossing = []
        for chunk in sections[f"crossing {check}"].split("-- into ")[1:]:
            into, _, body = chunk.partition("\n")
            paths = path_reports(body)
            if paths is None or ("Startpoint: " in body) != bool(paths):
                result["missing"].append(f"crossing {check} paths into {into}")
                continue
            for path in paths:
                path["into"] = into
                path["from_unit"] = owner(path["start"])
                path["to_unit"] = owner(path["end"])
            crossing += paths
        if not crossing:
            result["missing"].append(f"crossing {check} paths")
        crossing.sort(key=lambda p: p["slack"])
        result[f"crossing_{check}"] = crossing
        for path in crossing:
            if path["slack"] < 0:
                result["failing"].append(f"crossing {check} {path['start']} -> {path['end']} "
                                         f"{path['slack']:.1f}")

    # Cost of the run
    cost = read_text(block_dir / f"{corner}.time") or ""
    result["seconds"] = number(cost, r"elapsed ([\d.]+) s", float)
    memory = number(cost, r"peak memory (\d+) KB")
    result["memory_mb"] = memory // 1024 if memory is not None else None
    if result["seconds"] is None:
        result["missing"].append("run time")
    return result


def print_block(results):
    for result in results:
        corner = result["corner"]
        for what in result["missing"]:
            print(f"pnr_report: {corner}: no {what}", file=sys.stderr)
        if not all(check in result for check, _ in BLOCK_CHECKS):
            continue
        print(f"{corner}: setup {result['setup']['worst']:.1f} / {result['setup']['total']:.1f}, "
              f"hold {result['hold']['worst']:.1f} / {result['hold']['total']:.1f}, "
              f"recovery {result['recovery']['worst']:.1f}, removal {result['removal']['worst']:.1f}, "
              f"clk latency {' to '.join(result['latency'][0]) if result['latency'] else '-'} "
              f"(spread {cell(result.get('spread'))}), "
              f"{cell(result['seconds'])} s, {cell(result['memory_mb'])} MB")
        print(f"  {result['clock']} clocks: " + ", ".join(
            f"{inst} {low:.1f}-{high:.1f} (+{delay:.1f})"
            for inst, (low, high, delay) in result["trees"].items()))
        for check, _ in BLOCK_CHECKS:
            path = result[check]["path"]
            print(f"  {check:9} {path['start']} -> {path['end']}  {path['slack']:.1f}")
        for check in ("setup", "hold"):
            for path in result.get(f"crossing_{check}", [])[:5]:
                shares = ", ".join(f"{k} {v:.1f}" for k, v in path["shares"].items())
                print(f"  crossing {check:5} {path['from_unit']} -> {path['to_unit']}  "
                      f"{path['start']} -> {path['end']}  {path['slack']:.1f}  ({shares}, "
                      f"capture clock {cell(path['capture_clock'])})")
        for what in result["failing"]:
            print(f"pnr_report: {corner}: failing {what}", file=sys.stderr)


def block(block_dir, corners, units):
    results = [block_corner(block_dir, corner, units) for corner in corners]
    (block_dir / "result.json").write_text(json.dumps(results, indent=1) + "\n")
    print_block(results)
    return 0 if all(not r["missing"] and not r["failing"] for r in results) else 1


def main(argv):
    command = argv[1]
    if command == "unit":
        unit_dir, unit = Path(argv[2]), argv[3]
        result = unit_result(unit_dir, unit)
        (unit_dir / "result.json").write_text(json.dumps(result, indent=1) + "\n")
        print_table([result])
        return 0 if passed(result) else 1
    if command == "summary":
        build = Path(argv[2])
        results = [unit_result(build / unit, unit) for unit in argv[3:]]
        print_table(results)
        return 0 if all(passed(r) for r in results) else 1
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
    if command == "block-top":
        block_top(argv[2], argv[3], argv[4:])
        return 0
    if command == "block":
        split = argv.index("--")
        return block(Path(argv[2]), argv[3:split], argv[split + 1:])
    if command == "budgets":
        budgets(Path(argv[2]), Path(argv[3]))
        return 0
    print(f"pnr_report: unknown command {command}")
    return 2


if __name__ == "__main__":
    sys.exit(main(sys.argv))
