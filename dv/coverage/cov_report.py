#!/usr/bin/env python3
# =============================================================================
# cov_report.py : line and branch figures per module and unit
# =============================================================================
"""Read a merged Verilator coverage file and give the line and branch figures
of the shipped RTL, per module, per unit and in total.

Points are merged over instances by module, file, line, column and kind. A
source line counts once per module and is covered when a point that holds it
was hit. Every branch point (if, else, then and else of a condition, case item
kept by Verilator as a branch) is one branch. Points outside the RTL folder
are left out. Exclusions are read from a file of tab-separated rows:

    module  kind  pattern  reason

where kind is line, branch or both, and pattern is a regular expression
searched in the source text of the lines that a point holds, or
in-function:NAME, a regular expression for the name of the function whose body
holds the point. Every row must give a reason and must match at least one
point. Verilator names each parameter set of a module apart (lv_ram_sp__D400_W2),
and those are counted as the one module they come from.
"""

import argparse
import collections
import pathlib
import re
import sys

KINDS = ("line", "branch", "both")


def fail(message):
    print(f"coverage: FAIL {message}")
    sys.exit(1)


def parse_lines(text):
    """Source lines of an S field such as 104-105,128-147."""
    lines = []
    for part in text.split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        if not low.isdigit() or (high and not high.isdigit()):
            raise ValueError(part)
        lines.extend(range(int(low), int(high or low) + 1))
    return lines


def read_points(path, root):
    """Merged points of the RTL: key -> [count, file, lines, kind]."""
    points = {}
    rtl = root / "rtl"
    text = path.read_text(errors="strict").splitlines()
    if not text or not text[0].startswith("# SystemC::Coverage"):
        fail(f"{path} is not a coverage file")
    for number, line in enumerate(text[1:], 2):
        if not line.strip():
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            fail(f"{path}:{number} not parsed")
        fields = {}
        for item in match.group(1).split("\x01"):
            if not item:
                continue
            name, sep, value = item.partition("\x02")
            if not sep:
                fail(f"{path}:{number} field not parsed")
            fields[name] = value
        for name in ("f", "l", "t", "page"):
            if name not in fields:
                fail(f"{path}:{number} lacks field {name}")
        kind = fields["t"]
        if kind not in ("line", "branch"):
            continue
        source = pathlib.Path(fields["f"])
        if not source.is_absolute():
            source = root / source
        try:
            source.resolve().relative_to(rtl.resolve())
        except ValueError:
            continue
        page = fields["page"]
        if "/" not in page:
            fail(f"{path}:{number} page {page} names no module")
        module = page.split("/", 1)[1].split("__", 1)[0]
        try:
            lines = parse_lines(fields.get("S", ""))
        except ValueError as error:
            fail(f"{path}:{number} source lines {error} not parsed")
        key = (module, str(source), fields["l"], fields.get("n", ""), kind, fields.get("o", ""))
        entry = points.setdefault(key, [0, source, lines, kind, int(fields["l"])])
        entry[0] += int(match.group(2))
    return points


def read_exclusions(path):
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        parts = line.split("\t")
        parts = [part.strip() for part in parts if part.strip()]
        if len(parts) != 4:
            fail(f"{path}:{number} needs module, kind, pattern and reason")
        module, kind, pattern, reason = parts
        if kind not in KINDS:
            fail(f"{path}:{number} kind {kind} is not one of {', '.join(KINDS)}")
        try:
            regex = re.compile(pattern)
        except re.error as error:
            fail(f"{path}:{number} pattern: {error}")
        rows.append({"where": f"{path}:{number}", "module": module, "kind": kind, "regex": regex,
                     "reason": reason, "matched": 0})
    return rows


def source_lines(cache, source):
    if source not in cache:
        try:
            cache[source] = source.read_text().splitlines()
        except OSError:
            fail(f"source {source} not readable")
    return cache[source]


def source_text(cache, source, lines):
    text = source_lines(cache, source)
    return "\n".join(text[line - 1] for line in lines if 0 < line <= len(text))


def function_of(cache, source, line):
    """Name of the function whose body holds a source line, or None."""
    key = ("functions", source)
    if key not in cache:
        names = []
        name = None
        for text in source_lines(cache, source):
            code = text.split("//", 1)[0]
            match = re.match(r"\s*function\b.*?(\w+)\s*(\(|;)", code)
            if match:
                name = match.group(1)
            names.append(name)
            if re.match(r"\s*endfunction\b", code):
                name = None
        cache[key] = names
    names = cache[key]
    return names[line - 1] if 0 < line <= len(names) else None


def matches(row, cache, source, held, line):
    pattern = row["regex"].pattern
    if pattern.startswith("in-function:"):
        name = function_of(cache, source, held[0] if held else line)
        return name is not None and re.fullmatch(pattern[len("in-function:"):], name) is not None
    return row["regex"].search(source_text(cache, source, held)) is not None


def excluded(rows, cache, module, kind, source, held, line):
    for row in rows:
        if row["module"] != module or row["kind"] not in (kind, "both"):
            continue
        if matches(row, cache, source, held, line):
            row["matched"] += 1
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--min-line", type=float, default=90.0)
    parser.add_argument("--min-branch", type=float, default=90.0)
    parser.add_argument("--report", required=True)
    parser.add_argument("data")
    args = parser.parse_args()

    root = pathlib.Path(args.root)
    data = pathlib.Path(args.data)
    if not data.is_file():
        fail(f"{data} missing")
    points = read_points(data, root)
    if not points:
        fail(f"{data} holds no point of the RTL")
    rows = read_exclusions(pathlib.Path(args.exclude))

    cache = {}
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(lambda: [0, 0])
    units = {}
    skipped = collections.Counter()
    for (module, _, _, _, kind, _), (count, source, held, _, line) in points.items():
        # A module belongs to the unit folder of its own file, not to a header it includes
        unit = source.resolve().relative_to((root / "rtl").resolve()).parts[0]
        if units.get(module) in (None, "include"):
            units[module] = unit
        if excluded(rows, cache, module, kind, source, held, line):
            skipped[kind] += 1
            continue
        for line in held:
            key = (str(source), line)
            lines[module][key] = lines[module].get(key, False) or count > 0
        if kind == "branch":
            branches[module][1] += 1
            branches[module][0] += count > 0

    for row in rows:
        if not row["matched"]:
            fail(f"{row['where']} exclusion matches no point")

    modules = sorted(set(lines) | set(branches), key=lambda name: (units[name], name))
    by_unit = collections.defaultdict(lambda: [0, 0, 0, 0])
    table = []
    for module in modules:
        line_hit = sum(lines[module].values())
        line_total = len(lines[module])
        branch_hit, branch_total = branches[module]
        figures = by_unit[units[module]]
        figures[0] += line_hit
        figures[1] += line_total
        figures[2] += branch_hit
        figures[3] += branch_total
        table.append((units[module], module, line_hit, line_total, branch_hit, branch_total))

    out = []
    out.append(f"{'Unit':<8} {'Module':<18} {'Lines':>13} {'%':>6} {'Branches':>13} {'%':>6}")
    for unit, module, line_hit, line_total, branch_hit, branch_total in table:
        out.append(f"{unit:<8} {module:<18} {line_hit:>6}/{line_total:<6} {percent(line_hit, line_total):6.1f} "
                   f"{branch_hit:>6}/{branch_total:<6} {percent(branch_hit, branch_total):6.1f}")
    out.append("")
    for unit in sorted(by_unit):
        line_hit, line_total, branch_hit, branch_total = by_unit[unit]
        out.append(f"{unit:<8} {'(unit)':<18} {line_hit:>6}/{line_total:<6} {percent(line_hit, line_total):6.1f} "
                   f"{branch_hit:>6}/{branch_total:<6} {percent(branch_hit, branch_total):6.1f}")
    total = [sum(figures[index] for figures in by_unit.values()) for index in range(4)]
    line_figure = percent(total[0], total[1])
    branch_figure = percent(total[2], total[3])
    out.append(f"{'total':<8} {'':<18} {total[0]:>6}/{total[1]:<6} {line_figure:6.1f} "
               f"{total[2]:>6}/{total[3]:<6} {branch_figure:6.1f}")
    out.append(f"excluded points: {skipped['line']} line, {skipped['branch']} branch, by {len(rows)} rows")

    # Uncovered points, for the test plan's list of groups under the figure
    missed = []
    for (module, source, line, column, kind, what), (count, path, held, _, first) in sorted(points.items()):
        if count == 0 and not any(row["module"] == module and row["kind"] in (kind, "both") and
                                  matches(row, cache, path, held, first) for row in rows):
            name = path.resolve().relative_to(root.resolve())
            missed.append(f"{module:<18} {kind:<6} {what:<10} {name}:{line}")
    report = pathlib.Path(args.report)
    report.write_text("\n".join(out) + "\n\nPoints never hit:\n" + "\n".join(missed) + "\n")
    print("\n".join(out))

    verdict = line_figure >= args.min_line and branch_figure >= args.min_branch
    print(f"coverage: {'PASS' if verdict else 'FAIL'} lines {line_figure:.1f}% branches {branch_figure:.1f}% "
          f"(minimum {args.min_line:.0f}% and {args.min_branch:.0f}%)")
    return 0 if verdict else 1


if __name__ == "__main__":
    sys.exit(main())
