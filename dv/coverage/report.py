#!/usr/bin/env python3
# RTL line and branch coverage report

import argparse
import collections
import pathlib
import re
import sys

RECORD = re.compile(r"^C '(.*)' (\d+)$")
FIELD = re.compile(r"\x01([^\x02]+)\x02([^\x01]*)")


def parse_record(text):
    """Split one point's key into its fields (file, line, column, type, kind, lines)."""
    return dict(FIELD.findall(text))


def source_lines(spec, line):
    lines = set()
    for part in filter(None, spec.split(",")):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        else:
            lines.add(int(part))
    return lines or {line}


def read_exclusions(path):
    rules = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 2)
        if len(fields) < 3:
            sys.exit(f"{path}:{number}: an exclusion needs a file, lines and a reason")
        file_name, span, reason = fields
        if span == "*":
            lines = None
        else:
            first, _, last = span.partition("-")
            lines = range(int(first), int(last or first) + 1)
        rules.append((file_name, lines, reason, number))
    return rules


def excluded(rules, file_name, lines, used):
    for rule in rules:
        rule_file, rule_lines, _, number = rule
        if rule_file != file_name:
            continue
        if rule_lines is None or any(line in rule_lines for line in lines):
            used.add(number)
            return True
    return False


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--exclusions", type=pathlib.Path, required=True)
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--prefix", default="rtl/")
    parser.add_argument("--uncovered", type=pathlib.Path)
    parser.add_argument("data", nargs="+", type=pathlib.Path)
    args = parser.parse_args()

    rules = read_exclusions(args.exclusions)
    used = set()

    # Merge the points of every run by source position, over all instances
    points = {}
    files_read = 0
    for path in args.data:
        if not path.is_file():
            print(f"missing coverage file {path}")
            return 1
        files_read += 1
        for text in path.read_text(errors="replace").splitlines():
            match = RECORD.match(text)
            if not match:
                continue
            fields = parse_record(match.group(1))
            file_name = fields.get("f", "")
            page = fields.get("page", "")
            if not file_name.startswith(args.prefix) or not page.startswith(("v_line", "v_branch")):
                continue
            line = int(fields["l"])
            key = (file_name, line, fields.get("n", "0"), fields.get("o", ""))
            count = int(match.group(2))
            entry = points.setdefault(key, [page.split("/")[0], source_lines(fields.get("S", ""), line), 0])
            entry[2] = max(entry[2], count)
    if files_read == 0 or not points:
        print("no coverage points read")
        return 1

    # Count lines and branches per file
    line_hits = collections.defaultdict(dict)
    branches = collections.defaultdict(lambda: [0, 0])
    uncovered = []
    excluded_points = 0
    for (file_name, line, column, kind), (page, lines, count) in sorted(points.items()):
        if excluded(rules, file_name, lines | {line}, used):
            excluded_points += 1
            continue
        for source in lines:
            line_hits[file_name][source] = line_hits[file_name].get(source, False) or count > 0
        if page == "v_branch" or kind == "case":
            branches[file_name][0] += 1
            branches[file_name][1] += count > 0
        if count == 0:
            uncovered.append(f"{file_name}:{line}: {kind} never taken")

    # Print the table
    print(f"{'file':56} {'lines':>13} {'branches':>13}")
    total_lines = [0, 0]
    total_branches = [0, 0]
    for file_name in sorted(set(line_hits) | set(branches)):
        lines = line_hits[file_name]
        hit = sum(lines.values())
        branch_all, branch_hit = branches[file_name]
        total_lines[0] += len(lines)
        total_lines[1] += hit
        total_branches[0] += branch_all
        total_branches[1] += branch_hit
        print(f"{file_name:56} {hit:6}/{len(lines):<6} {branch_hit:6}/{branch_all:<6}")
    line_percent = 100.0 * total_lines[1] / max(total_lines[0], 1)
    branch_percent = 100.0 * total_branches[1] / max(total_branches[0], 1)
    print(f"{'total':56} {total_lines[1]:6}/{total_lines[0]:<6} {total_branches[1]:6}/{total_branches[0]:<6}")
    print(f"line coverage {line_percent:.1f} %, branch coverage {branch_percent:.1f} %, "
          f"{excluded_points} points excluded, {len(args.data)} runs")

    if args.uncovered:
        args.uncovered.write_text("\n".join(uncovered) + "\n")
        print(f"uncovered points in {args.uncovered}")

    # Every exclusion must still match a point
    status = 0
    for file_name, _, reason, number in rules:
        if number not in used:
            print(f"{args.exclusions}:{number}: exclusion of {file_name} matches no point")
            status = 1
    if line_percent < args.minimum or branch_percent < args.minimum:
        print(f"FAILED: coverage below {args.minimum:g} %")
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
