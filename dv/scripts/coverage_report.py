#!/usr/bin/env python3
"""Coverage figures from the merged Verilator data."""

import argparse
import pathlib
import re
import sys
from collections import defaultdict

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0


def read_info(path, root):
    """Read the lcov records of the RTL files, keyed by repository path."""
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    current = None
    for number, text in enumerate(path.read_text().splitlines(), 1):
        tag, _, value = text.partition(":")
        if tag == "SF":
            source = pathlib.Path(value)
            if not source.is_absolute():
                source = root / source
            source = source.resolve()
            current = str(source.relative_to(root)) if source.is_relative_to(root) else None
        elif tag == "DA":
            line, count = value.split(",")[:2]
            if current:
                lines[current][int(line)] = lines[current].get(int(line), 0) + int(count)
        elif tag == "BRDA":
            line, block, branch, count = value.split(",")
            if current:
                key = (int(line), block, branch)
                hits = 0 if count == "-" else int(count)
                branches[current][key] = branches[current].get(key, 0) + hits
        elif tag not in ("TN", "FN", "FNDA", "FNF", "FNH", "LF", "LH", "BRF", "BRH", "end_of_record", ""):
            raise SystemExit(f"coverage: cannot parse line {number} of {path}: {text!r}")
    return lines, branches


def read_user_points(path):
    """Sum the cover-point counts of the cover module by name."""
    counts = defaultdict(int)
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for number, text in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if text.startswith("#") or not text.strip():
            continue
        match = pattern.match(text)
        if not match:
            raise SystemExit(f"coverage: cannot parse line {number} of {path}")
        keys = dict(field.split("\x02", 1) for field in match.group(1).split("\x01") if field)
        if keys.get("t") == "user" and keys.get("page", "").endswith("/cq_cover"):
            counts[keys["o"]] += int(match.group(2))
    return counts


def read_plan(path):
    """Cover point names from the test plan's cover point table."""
    names = re.findall(r"^\s+\* - ``(cov_\w+)``", path.read_text(), re.MULTILINE)
    if not names:
        raise SystemExit(f"coverage: {path} names no cover point")
    return names


def read_exclusions(path, root):
    """Exclusions as file, trimmed line text and reason."""
    rows = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if len(fields) != 3 or not all(field.strip() for field in fields):
            raise SystemExit(f"coverage: line {number} of {path} needs a file, a line text and a reason")
        rows.append(tuple(field.strip() for field in fields))
    excluded = defaultdict(set)
    for file, wanted, reason in rows:
        source = root / file
        if not source.is_file():
            raise SystemExit(f"coverage: exclusion names {file}, which does not exist")
        found = [n for n, text in enumerate(source.read_text().splitlines(), 1) if text.strip() == wanted]
        if not found:
            raise SystemExit(f"coverage: exclusion line is gone from {file}: {wanted}")
        excluded[file].update(found)
    return rows, excluded


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    for option in ("root", "info", "data", "exclusions", "plan", "summary"):
        parser.add_argument(f"--{option}", required=True, type=pathlib.Path)
    args = parser.parse_args()
    root = args.root.resolve()
    for path in (args.info, args.data, args.exclusions, args.plan):
        if not path.is_file():
            raise SystemExit(f"coverage: {path} is missing")

    lines, branches = read_info(args.info, root)
    rows, excluded = read_exclusions(args.exclusions, root)
    plan = read_plan(args.plan)
    points = read_user_points(args.data)

    # Pick the RTL files, the bound checkers apart
    sources = sorted(str(p.relative_to(root)) for p in (root / "rtl").glob("*.sv"))
    # A file with no procedural block has no line or branch point
    modules = [s for s in sources if re.search(r"^\s*always", (root / s).read_text(), re.MULTILINE)]
    problems = []
    for source in modules:
        if source not in lines:
            problems.append(f"{source} has no line coverage data")

    # Count lines and branches per file
    report = []
    totals = [0, 0, 0, 0]
    uncovered = []
    for source in sources:
        if source not in lines:
            continue
        skip = excluded.get(source, set())
        line_points = {n: c for n, c in lines[source].items() if n not in skip}
        branch_points = {k: c for k, c in branches.get(source, {}).items() if k[0] not in skip}
        figures = [
            sum(1 for c in line_points.values() if c > 0), len(line_points),
            sum(1 for c in branch_points.values() if c > 0), len(branch_points),
        ]
        totals = [a + b for a, b in zip(totals, figures)]
        report.append((source, figures))
        missed = sorted({n for n, c in line_points.items() if c == 0} |
                        {k[0] for k, c in branch_points.items() if c == 0})
        if missed:
            uncovered.append(f"{source}: {', '.join(map(str, missed))}")

    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    if totals[1] == 0 or totals[3] == 0:
        problems.append("the data holds no RTL line or branch point")
    if line_total < LINE_TARGET:
        problems.append(f"line coverage {line_total:.1f} % is below {LINE_TARGET:.0f} %")
    if branch_total < BRANCH_TARGET:
        problems.append(f"branch coverage {branch_total:.1f} % is below {BRANCH_TARGET:.0f} %")

    # Check the cover points against the plan
    missed_points = [name for name in plan if points.get(name, 0) == 0]
    unplanned = sorted(set(points) - set(plan))
    for name in missed_points:
        problems.append(f"cover point {name} is missed")
    for name in unplanned:
        problems.append(f"cover point {name} is not in the test plan")

    # Write the summary
    out = ["Line and branch coverage of rtl/*.sv (bound checkers apart), merged over the passing tests", ""]
    out.append(f"{'file':32} {'lines':>15} {'line %':>7} {'branches':>15} {'branch %':>8}")
    for source, (lh, lt, bh, bt) in report:
        out.append(f"{source:32} {f'{lh}/{lt}':>15} {percent(lh, lt):7.1f} {f'{bh}/{bt}':>15} {percent(bh, bt):8.1f}")
    out.append(f"{'total':32} {f'{totals[0]}/{totals[1]}':>15} {line_total:7.1f} "
               f"{f'{totals[2]}/{totals[3]}':>15} {branch_total:8.1f}")
    out.append(f"targets: {LINE_TARGET:.0f} % of lines and {BRANCH_TARGET:.0f} % of branches in total")
    out += ["", f"Exclusions ({len(rows)} rows of {args.exclusions.name})"]
    out += [f"  {file}: {text}  ({reason})" for file, text, reason in rows] or ["  none"]
    out += ["", "Cover points"]
    out += [f"  {name:32} {points.get(name, 0):>9}{'  MISSED' if points.get(name, 0) == 0 else ''}" for name in plan]
    out += ["", "Uncovered lines and branch lines"]
    out += [f"  {entry}" for entry in uncovered] or ["  none"]
    out += ["", "Result: " + ("PASS" if not problems else "FAIL")]
    out += [f"  {problem}" for problem in problems]
    args.summary.write_text("\n".join(out) + "\n")
    shown = out[:out.index("Uncovered lines and branch lines")] + out[-1 - len(problems):]
    print("\n".join(shown))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
