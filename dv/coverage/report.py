#!/usr/bin/env python3
# ============================================================================
# report.py : line, branch and cover point figures from coverage data
# ============================================================================
"""Points are merged over instances, so a unit's figure is that of its
module source. A line counts once, and is hit when any point that starts on
it or spans it was hit, so the condition line of an if is hit when either
arm is taken. A branch is one arm as Verilator records it: the then and else
arm of an if (also the implicit else), each arm of an if-else-if chain, each
case item and each arm of a conditional operator. Straight-line blocks are
lines only.
"""
import argparse
import collections
import os
import sys

ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


def read_points(path):
    points = collections.defaultdict(int)
    info = {}
    with open(path, encoding="utf-8", errors="replace") as handle:
        for row in handle:
            if not row.startswith("C '"):
                continue
            key, count = row[3:].rstrip("\n").rsplit("' ", 1)
            fields = dict(part.split("\x02", 1) for part in key.split("\x01")[1:])
            ident = (fields["f"], int(fields["l"]), fields.get("n", ""), fields["t"],
                     fields.get("o", ""))
            points[ident] += int(count)
            info[ident] = fields
    return points, info


def span_lines(text):
    lines = set()
    for part in filter(None, (text or "").split(",")):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_exclusions(path):
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, row in enumerate(handle, 1):
            if not row.strip() or row.startswith("#"):
                continue
            cells = row.rstrip("\n").split("\t")
            if len(cells) != 5 or not all(cell.strip() for cell in (cells[0], cells[1], cells[3], cells[4])):
                sys.exit(f"coverage: {path}:{number}: expected file, anchor, line, arm and reason")
            rows.append((number, *[cell.strip() for cell in cells]))
    return rows


def locate(root, file, anchor, point):
    """Line number of the first line reading `point` at or after the single
    line reading `anchor`, or None."""
    try:
        with open(os.path.join(root, file), encoding="utf-8") as handle:
            text = [line.strip() for line in handle]
    except OSError:
        return None
    anchors = [i for i, line in enumerate(text) if line == anchor]
    if len(anchors) != 1:
        return None
    target = point or anchor
    for i in range(anchors[0], len(text)):
        if text[i] == target:
            return i + 1
    return None


def function_lines(root, file, line):
    """Lines from `line` to the next endfunction."""
    with open(os.path.join(root, file), encoding="utf-8") as handle:
        text = [row.strip() for row in handle]
    for end in range(line - 1, len(text)):
        if text[end] == "endfunction":
            return set(range(line, end + 2))
    return set()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--root", default=".")
    parser.add_argument("--rtl", default="rtl",
                        help="folder of the RTL files counted; its subfolders are not")
    parser.add_argument("--label", default="", help="name of the block in the closing lines")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--out", required=True)
    parser.add_argument("--runs", nargs="*", default=[],
                        help="data of each run, to name the runs that hit each cover point")
    args = parser.parse_args()

    points, info = read_points(args.data)
    if not points:
        sys.exit(f"coverage: {args.data} holds no coverage points")
    failures = []

    # ------------------------------------------------------------------------
    # Exclusions
    # ------------------------------------------------------------------------
    excluded = set()
    excluded_covers = {}
    exclusion_report = []
    for number, file, anchor, point, arm, reason in read_exclusions(args.exclusions):
        if file == "cover":
            excluded_covers[anchor] = reason
            exclusion_report.append(f"cover {anchor}: {reason}")
            continue
        line = locate(args.root, file, anchor, point)
        if arm == "function" and line is not None:
            # Constant functions run only at elaboration
            lines = function_lines(args.root, file, line)
            matched = [p for p in points if p[0] == file and p[1] in lines and p[3] != "user"]
        else:
            matched = [p for p in points
                       if p[0] == file and p[1] == line and p[3] != "user" and arm in ("*", p[4])]
        if line is None or not matched:
            failures.append(f"exclusion on line {number} of {args.exclusions} matches no point")
            continue
        excluded.update(matched)
        exclusion_report.append(f"{file}:{line} {arm}, points {len(matched)}: {reason}")

    # ------------------------------------------------------------------------
    # Lines and branches per RTL file
    # ------------------------------------------------------------------------
    line_hit = collections.defaultdict(dict)
    branch = collections.defaultdict(lambda: [0, 0])
    missed = []
    for ident, count in points.items():
        file, line, _, kind, comment = ident
        if os.path.dirname(file) != args.rtl.rstrip("/") or kind == "user":
            continue
        if ident in excluded:
            continue
        for number in span_lines(info[ident].get("S")) | {line}:
            line_hit[file][number] = line_hit[file].get(number, False) or count > 0
        if comment in ARMS:
            branch[file][1] += 1
            branch[file][0] += count > 0
            if count == 0:
                missed.append(f"{file}:{line} {comment} arm never taken")
    for file, lines in line_hit.items():
        for number, hit in sorted(lines.items()):
            if not hit:
                missed.append(f"{file}:{number} line never run")

    rows = []
    total = [0, 0, 0, 0]
    for file in sorted(set(line_hit) | set(branch)):
        lines_hit = sum(line_hit[file].values())
        lines_all = len(line_hit[file])
        branches_hit, branches_all = branch[file]
        total = [a + b for a, b in zip(total, (lines_hit, lines_all, branches_hit, branches_all))]
        rows.append((file, lines_hit, lines_all, branches_hit, branches_all))

    def percent(hit, whole):
        return 100.0 * hit / whole if whole else 100.0

    out = []
    out.append(f"{'Unit':<28} {'Lines':>13} {'%':>6}  {'Branches':>13} {'%':>6}")
    for file, lh, la, bh, ba in rows + [("total", *total)]:
        out.append(f"{os.path.basename(file):<28} {lh:>6}/{la:<6} {percent(lh, la):6.1f}  "
                   f"{bh:>6}/{ba:<6} {percent(bh, ba):6.1f}")
    line_total = percent(total[0], total[1])
    branch_total = percent(total[2], total[3])
    if line_total < args.target:
        failures.append(f"line coverage {line_total:.1f} % is below {args.target:.0f} %")
    if branch_total < args.target:
        failures.append(f"branch coverage {branch_total:.1f} % is below {args.target:.0f} %")

    # ------------------------------------------------------------------------
    # Cover points
    # ------------------------------------------------------------------------
    covers = collections.defaultdict(int)
    for ident, count in points.items():
        if ident[3] == "user":
            name = info[ident].get("o", "")
            covers[(os.path.basename(ident[0]), name)] += count
    if not covers:
        failures.append("no cover points in the data; was the simulator built with user coverage")
    hit_by = collections.defaultdict(list)
    for run in args.runs:
        run_points, run_info = read_points(run)
        name_of_run = os.path.basename(run)[:-len(".dat")]
        for ident, count in run_points.items():
            if ident[3] == "user" and count > 0:
                hit_by[(os.path.basename(ident[0]), run_info[ident].get("o", ""))].append(name_of_run)
    out.append("")
    out.append(f"{'Cover point':<30} {'File':<26} {'Hits':>8}  Runs")
    for (file, name), count in sorted(covers.items()):
        note = ", ".join(sorted(hit_by[(file, name)]))
        if count == 0 and name in excluded_covers:
            note = "excluded"
        elif count == 0:
            failures.append(f"cover point {name} in {file} was never hit")
            note = "never hit"
        out.append(f"{name:<30} {file:<26} {count:>8}  {note}")
    for name in excluded_covers:
        if not any(name == cover_name for _, cover_name in covers):
            failures.append(f"excluded cover point {name} is not in the data")

    out.append("")
    out.append("Exclusions:")
    out.extend(f"  {row}" for row in exclusion_report or ["none"])

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(out) + "\n")
    with open(os.path.join(args.out, "missed.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(sorted(missed, key=lambda m: (m.split(":")[0], int(m.split(":")[1].split()[0])))) + "\n")
    print("\n".join(out))
    label = f"{args.label} " if args.label else ""
    print(f"coverage: {label}lines {line_total:.1f} %, branches {branch_total:.1f} %, "
          f"{sum(1 for c in covers.values() if c)} of {len(covers)} cover points hit")
    for failure in failures:
        print(f"coverage: {label}FAIL {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
