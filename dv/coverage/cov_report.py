#!/usr/bin/env python3
# =============================================================================
# cov_report.py : merge coverage runs, judge lines, branches and covers
# =============================================================================
"""Usage: cov_report.py --out DIR [--exclusions FILE] [--plan FILE]
                        [--min PCT] [--rtl PREFIX] [--cover-module NAME]
                        [--plan-prefix TEXT] [--plan-skip TEXT] RUN.dat ...

Each RUN.dat is one simulation run, named by its file stem. The runs are
merged with verilator_coverage, and the merged file is read back here so that
exclusions apply per line and per branch. Only files under the RTL prefix
(rtl/ by default) are counted, by unit: the folder below the prefix, or the
file where there is none. Plan rows are those whose cover point starts with
the plan prefix and not with the skipped text. Exit status 1 when line or
branch coverage is below the minimum, an exclusion is malformed, stale or
hit, or a test plan cover point is not hit by the case named for it."""

import argparse
import collections
import os
import re
import subprocess
import sys

RTL_PREFIX = "rtl/"
COVER_MODULE = "pk_cfar_cov"
PLAN_PREFIX = "c_"

# -----------------------------------------------------------------------------
# Coverage data
# -----------------------------------------------------------------------------
Point = collections.namedtuple("Point", "file line column kind comment page lines hier count")


def line_set(text):
    lines = []
    for part in text.split(","):
        if not part:
            continue
        if "-" in part:
            first, last = part.split("-")
            lines.extend(range(int(first), int(last) + 1))
        else:
            lines.append(int(part))
    return lines


def read_points(path):
    points = []
    with open(path) as handle:
        for text in handle:
            if not text.startswith("C '"):
                continue
            end = text.rindex("'")
            fields = {}
            for item in text[3:end].split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            line = int(fields.get("l", "0"))
            points.append(Point(fields.get("f", ""), line, fields.get("n", ""),
                                fields.get("t", ""), fields.get("o", ""),
                                fields.get("page", ""), line_set(fields.get("S", "")),
                                fields.get("h", ""), int(text[end + 1:])))
    return points


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
Exclusion = collections.namedtuple("Exclusion", "file first last branch reason where")


def read_exclusions(path, errors):
    result = []
    if not path:
        return result
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            where = f"{path}:{number}"
            fields = text.split(None, 2)
            match = re.fullmatch(r"(\d+)(?:-(\d+))?(?::(\w+))?", fields[1]) if len(fields) > 1 else None
            if len(fields) < 3 or not match:
                errors.append(f"{where}: expected 'file line[-line][:branch] reason'")
                continue
            first = int(match.group(1))
            last = int(match.group(2) or first)
            result.append(Exclusion(fields[0], first, last, match.group(3), fields[2], where))
    return result


def excluded_line(exclusions, file, line):
    for item in exclusions:
        if item.file == file and item.branch is None and item.first <= line <= item.last:
            return item
    return None


def excluded_branch(exclusions, file, line, comment):
    for item in exclusions:
        if item.file == file and item.first <= line <= item.last and item.branch in (None, comment):
            return item
    return None


# -----------------------------------------------------------------------------
# Test plan
# -----------------------------------------------------------------------------
def read_plan(path, prefix, skip, section=None):
    """Rows of the plan's tables whose first column names a cover point.

    With a section, only the table under that heading is read, where the
    points are named without their prefix, which is then added."""
    rows = []
    inside = section is None
    with open(path) as handle:
        lines = handle.read().split("\n")
    for number, text in enumerate(lines):
        if section is not None:
            underline = lines[number + 1] if number + 1 < len(lines) else ""
            if re.fullmatch(r"[=\-~^]{3,}", underline) and text.strip():
                inside = text.strip() == section
                continue
            if not inside:
                continue
            match = re.match(r"^([a-z]\w+)\s{2,}(\S+)", text)
            if match:
                rows.append((prefix + match.group(1), match.group(2)))
            continue
        match = re.match(r"^(c_\w+)\s{2,}(\S+)", text)
        if match and match.group(1).startswith(prefix) and not (skip and match.group(1).startswith(skip)):
            rows.append((match.group(1), match.group(2)))
    return rows


def unit_of(file, prefix):
    rest = file[len(prefix):]
    if "/" in rest:
        return rest.split("/")[0]
    return "top" if prefix == RTL_PREFIX else os.path.splitext(rest)[0]


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions")
    parser.add_argument("--plan")
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--tool", default="verilator_coverage")
    parser.add_argument("--rtl", default=RTL_PREFIX)
    # one module or a comma list
    parser.add_argument("--cover-module", default=COVER_MODULE)
    parser.add_argument("--plan-prefix", default=PLAN_PREFIX)
    parser.add_argument("--plan-skip")
    parser.add_argument("--plan-section")
    parser.add_argument("runs", nargs="+")
    args = parser.parse_args()

    errors = []
    os.makedirs(args.out, exist_ok=True)
    merged = os.path.join(args.out, "merged.dat")
    subprocess.run([args.tool, "--write", merged] + args.runs, check=True)
    subprocess.run([args.tool, "--write-info", os.path.join(args.out, "merged.info"), merged],
                   check=True)
    subprocess.run([args.tool, "--annotate", os.path.join(args.out, "annotated"),
                    "--annotate-min", "1", merged], check=True, stdout=subprocess.DEVNULL)

    names = sorted(os.path.splitext(os.path.basename(path))[0] for path in args.runs)
    with open(os.path.join(args.out, "runs.txt"), "w") as handle:
        handle.write("".join(f"{name}\n" for name in names))
    print(f"runs merged: {len(names)}")

    points = read_points(merged)
    exclusions = read_exclusions(args.exclusions, errors)
    used = set()

    # lines and branches, summed over instances
    line_count = collections.defaultdict(int)
    branch_count = collections.defaultdict(int)
    for point in points:
        if not point.file.startswith(args.rtl) or point.kind not in ("line", "branch"):
            continue
        # a branch also marks its own line, where the condition is evaluated
        lines = set(point.lines) | ({point.line} if point.kind == "branch" or not point.lines else set())
        key = (point.file, point.line, point.column, point.comment)
        if point.kind == "branch":
            branch_count[key] += point.count
        for line in lines:
            line_count[(point.file, line, key)] += point.count

    per_line = collections.defaultdict(int)
    for (file, line, key), count in line_count.items():
        per_line[(file, line)] = max(per_line[(file, line)], count)

    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    uncovered = collections.defaultdict(list)
    for (file, line), count in sorted(per_line.items()):
        item = excluded_line(exclusions, file, line)
        if item:
            used.add(item.where)
            if count:
                errors.append(f"{item.where}: {file}:{line} is excluded but was hit {count} times")
            continue
        unit = unit_of(file, args.rtl)
        units[unit][0] += 1
        units[unit][1] += 1 if count else 0
        if not count:
            uncovered[file].append(f"{line}")
    for (file, line, column, comment), count in sorted(branch_count.items()):
        item = excluded_branch(exclusions, file, line, comment)
        if item:
            used.add(item.where)
            if count:
                errors.append(f"{item.where}: {file}:{line} {comment} is excluded but was hit")
            continue
        unit = unit_of(file, args.rtl)
        units[unit][2] += 1
        units[unit][3] += 1 if count else 0
        if not count:
            uncovered[file].append(f"{line}:{comment}")

    for item in exclusions:
        if item.where not in used:
            errors.append(f"{item.where}: exclusion of {item.file} {item.first}-{item.last} "
                          "matches no coverage point")

    total = [0, 0, 0, 0]
    width = max([8] + [len(unit) for unit in units])
    print(f"{'unit':{width}s} {'lines':>14s} {'branches':>16s}")
    for unit in sorted(units):
        counts = units[unit]
        total = [a + b for a, b in zip(total, counts)]
        print(f"{unit:{width}s} {counts[1]:5d}/{counts[0]:<5d} {percent(counts[1], counts[0]):5.1f}% "
              f"{counts[3]:5d}/{counts[2]:<5d} {percent(counts[3], counts[2]):5.1f}%")
    line_pct = percent(total[1], total[0])
    branch_pct = percent(total[3], total[2])
    print(f"{'total':{width}s} {total[1]:5d}/{total[0]:<5d} {line_pct:5.1f}% "
          f"{total[3]:5d}/{total[2]:<5d} {branch_pct:5.1f}%  ({len(exclusions)} exclusions)")

    listing = os.path.join(args.out, "uncovered.txt")
    with open(listing, "w") as handle:
        for file in sorted(uncovered):
            handle.write(f"{file} {' '.join(uncovered[file])}\n")
    for file in sorted(uncovered):
        print(f"uncovered {file} {' '.join(uncovered[file])}")

    if line_pct < args.min:
        errors.append(f"line coverage {line_pct:.1f}% is below {args.min:.0f}%")
    if branch_pct < args.min:
        errors.append(f"branch coverage {branch_pct:.1f}% is below {args.min:.0f}%")

    # cover points per run and instance
    if args.plan:
        # a build with other parameters gives the module a suffixed name
        modules = "|".join(re.escape(name) for name in args.cover_module.split(","))
        page = re.compile(rf"v_user/({modules})(__P\w+)?")
        hits = collections.defaultdict(set)
        known = set()
        for path in args.runs:
            run = os.path.splitext(os.path.basename(path))[0]
            for point in read_points(path):
                if point.kind != "user" or not page.fullmatch(point.page):
                    continue
                known.add(point.comment)
                if point.count:
                    hits[point.comment].add(run)
        planned = set()
        unhit = 0
        for name, run in read_plan(args.plan, args.plan_prefix, args.plan_skip, args.plan_section):
            planned.add(name)
            runs = hits.get(name, set())
            if name not in known:
                errors.append(f"plan: cover point {name} is not in the coverage data")
            elif not runs:
                errors.append(f"plan: cover point {name} was never hit")
                unhit += 1
            elif run not in runs:
                errors.append(f"plan: cover point {name} not hit by {run}, "
                              f"hit by {', '.join(sorted(runs))}")
        for name in sorted(known - planned):
            print(f"note: cover point {name} is not in the test plan")
        print(f"cover points: {len(planned) - unhit} of {len(planned)} in the test plan hit")
        with open(os.path.join(args.out, "covers.txt"), "w") as handle:
            for name in sorted(known):
                runs = hits.get(name, set())
                handle.write(f"{name} {' '.join(sorted(runs)) or '-'}\n")

    for error in errors:
        print(f"coverage: {error}")
    if errors:
        print("coverage: FAIL")
        return 1
    print("coverage: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
