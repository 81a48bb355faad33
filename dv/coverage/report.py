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
    cover_rules = {}
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 2)
        if len(fields) < 3:
            sys.exit(f"{path}:{number}: an exclusion needs a file, lines and a reason")
        file_name, span, reason = fields
        if file_name == "cover":
            cover_rules[span] = (reason, number)
            continue
        if span == "*":
            lines = None
        else:
            first, _, last = span.partition("-")
            lines = range(int(first), int(last or first) + 1)
        rules.append((file_name, lines, reason, number))
    return rules, cover_rules


def read_cover_table(path):
    """Read the cover point names from the test plan's table (Name, Cover point, Test, Check)."""
    lines = path.read_text().splitlines()
    header = re.compile(r"^Name\s+Cover point\s+Test\s+Check\s*$")
    for index, text in enumerate(lines):
        if header.match(text) and index > 0 and lines[index - 1].startswith("="):
            break
    else:
        return None
    width = lines[index - 1].index(" ")
    names = []
    for text in lines[index + 2:]:
        if text.startswith("="):
            break
        cell = text[:width].strip()
        if not cell:
            continue
        match = re.fullmatch(r"``(\w+)``", cell)
        if not match:
            sys.exit(f"{path}: cannot read the cover point name '{cell}'")
        names.append(match.group(1))
    return names


def read_cover_hits(tests):
    """Collect the COVER lines of every test log, with the outcome of the test."""
    outcomes = tests / "outcomes"
    if not outcomes.is_file():
        return None
    hits = collections.defaultdict(list)
    for text in outcomes.read_text().splitlines():
        fields = text.split()
        if len(fields) != 5:
            continue
        verdict, simulator, bench, test, seed = fields
        log = tests / bench / f"{test}_{seed}_{simulator}.log"
        if not log.is_file():
            continue
        failure = ""
        names = set()
        for line in log.read_text(errors="replace").splitlines():
            if line.startswith("COVER "):
                names.add(line.split()[1])
            elif line.startswith("TEST FAILED") and not failure:
                failure = line
        for name in sorted(names):
            hits[name].append((f"{bench} {test} {seed}", verdict == "PASS", failure or verdict))
    return hits


def check_cover_points(table, tests, cover_rules, exclusions):
    """Print each cover point of the test plan and whether a passing test reached it."""
    names = read_cover_table(table)
    if not names:
        print(f"FAILED: no cover point table in {table}")
        return 1
    hits = read_cover_hits(tests)
    if hits is None:
        print(f"FAILED: no test outcomes in {tests}")
        return 1
    status = 0
    counts = collections.Counter()
    print()
    print(f"{'cover point':32} result")
    for name in names:
        passed = [test for test, good, _ in hits.get(name, []) if good]
        failed = [f"{test} ({reason})" for test, good, reason in hits.get(name, []) if not good]
        if passed:
            result = "hit in " + ", ".join(passed)
            counts["hit"] += 1
            if name in cover_rules:
                result += f", but {exclusions}:{cover_rules[name][1]} still excludes it"
                status = 1
        elif name in cover_rules:
            result = f"excluded: {cover_rules[name][0]}"
            counts["excluded"] += 1
        elif failed:
            result = "MISSED, reached only in failing tests: " + ", ".join(failed)
            counts["missed"] += 1
            status = 1
        else:
            result = "MISSED, reported by no test"
            counts["missed"] += 1
            status = 1
        print(f"{name:32} {result}")
    for name in sorted(set(hits) - set(names)):
        print(f"{name:32} FAILED: reported by {hits[name][0][0]} but not listed in {table}")
        status = 1
    for name, (_, number) in sorted(cover_rules.items()):
        if name not in names:
            print(f"{exclusions}:{number}: exclusion of cover point {name}, which {table} does not list")
            status = 1
    print(f"cover points: {counts['hit']} of {len(names)} hit, {counts['excluded']} excluded, "
          f"{counts['missed']} missed")
    return status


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
    parser.add_argument("--cover-points", type=pathlib.Path, required=True,
                        help="document whose table lists the cover points")
    parser.add_argument("--tests", type=pathlib.Path, required=True,
                        help="results folder of the run, with its outcomes and logs")
    parser.add_argument("data", nargs="+", type=pathlib.Path)
    args = parser.parse_args()

    rules, cover_rules = read_exclusions(args.exclusions)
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
    if check_cover_points(args.cover_points, args.tests, cover_rules, args.exclusions):
        print("FAILED: a cover point of the test plan is missed, stale or not listed")
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
