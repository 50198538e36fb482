#!/usr/bin/env python3
import argparse
import collections
import re
import sys

KINDS = {"v_line": "line", "v_branch": "branch"}


def read_points(path):
    points = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="replace") as handle:
        for text in handle:
            match = pattern.match(text.rstrip("\n"))
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\001"):
                if "\002" in item:
                    key, value = item.split("\002", 1)
                    fields[key] = value
            page = fields.get("page", "").split("/", 1)[0]
            kind = KINDS.get(page)
            if kind is None and page.startswith(("v_user", "v_covergroup")):
                kind = "user"
            if kind is None:
                continue
            # the same source point in every instance and build counts once
            key = (kind, fields.get("f", ""), int(fields.get("l", "0")),
                   fields.get("n", ""), fields.get("o", ""))
            first, last = key[2], key[2]
            span = fields.get("S", "")
            lines = set()
            for part in span.split(","):
                if re.fullmatch(r"\d+-\d+", part):
                    low, high = part.split("-")
                    lines.update(range(int(low), int(high) + 1))
                elif part.isdigit():
                    lines.add(int(part))
            if not lines or kind == "branch":
                lines = {first, last}
            entry = points.setdefault(key, {"count": 0, "lines": set(), "name": fields.get("o", "")})
            entry["count"] += int(match.group(2))
            entry["lines"] |= lines
    return points


def read_exclusions(path):
    exclusions = []
    errors = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            parts = text.split("\t")
            if len(parts) != 3 or not parts[2].strip():
                errors.append(f"{path}:{number}: want file, lines and a reason, tab separated")
                continue
            match = re.fullmatch(r"(\d+)(?:-(\d+))?|all", parts[1].strip())
            if not match:
                errors.append(f"{path}:{number}: bad line range '{parts[1]}'")
                continue
            if match.group(0) == "all":
                first, last = 1, sys.maxsize
            else:
                first = int(match.group(1))
                last = int(match.group(2) or first)
            exclusions.append({"file": parts[0].strip(), "first": first, "last": last,
                               "reason": parts[2].strip(), "where": f"{path}:{number}",
                               "used": 0})
    return exclusions, errors


def excluded(exclusions, source, line):
    for exclusion in exclusions:
        # a name ending in a slash takes the whole folder
        if exclusion["file"].endswith("/"):
            matches = source.startswith(exclusion["file"])
        else:
            matches = source == exclusion["file"]
        if matches and exclusion["first"] <= line <= exclusion["last"]:
            exclusion["used"] += 1
            return exclusion
    return None


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def uncovered_areas(points, limit):
    covered = collections.defaultdict(set)
    missed = collections.defaultdict(lambda: collections.defaultdict(int))
    for (kind, source, _, _, _), entry in points.items():
        if entry["count"] > 0:
            covered[source] |= entry["lines"]
    for (kind, source, _, _, _), entry in points.items():
        if entry["count"] == 0:
            # every line of the point is marked, the point is counted once
            for line in entry["lines"]:
                missed[source][line] += 0
            missed[source][min(entry["lines"])] += 1
    areas = []
    for source, lines in missed.items():
        ordered = sorted(lines)
        start = previous = ordered[0]
        count = lines[start]
        for line in ordered[1:]:
            # a gap with no covered point in it joins two runs
            gap = range(previous + 1, line)
            if any(other in covered[source] for other in gap) or line - previous > 8:
                areas.append((count, previous - start + 1, source, start, previous))
                start, count = line, 0
            previous = line
            count += lines[line]
        areas.append((count, previous - start + 1, source, start, previous))
    areas.sort(key=lambda area: (-area[0], -area[1], area[2], area[3]))
    return areas[:limit]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--prefix", default="rtl/")
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--areas", type=int, default=20)
    options = parser.parse_args()

    exclusions, errors = read_exclusions(options.exclusions)
    for error in errors:
        print(error)
    points = read_points(options.data)

    totals = collections.defaultdict(lambda: [0, 0])
    per_file = collections.defaultdict(lambda: collections.defaultdict(lambda: [0, 0]))
    kept = {}
    user = {}
    for key, entry in points.items():
        kind, source, line = key[0], key[1], key[2]
        if kind == "user":
            entry["excluded"] = excluded(exclusions, source, line)
            user[key] = entry
            continue
        if not source.startswith(options.prefix):
            continue
        if excluded(exclusions, source, line):
            continue
        kept[key] = entry
        hit = 1 if entry["count"] > 0 else 0
        per_file[source][kind][0] += hit
        per_file[source][kind][1] += 1
        totals[kind][0] += hit
        totals[kind][1] += 1

    print(f"{'file':<28} {'line points':>15} {'branch points':>15}")
    for source in sorted(per_file):
        cells = []
        for kind in ("line", "branch"):
            hit, total = per_file[source][kind]
            cells.append(f"{hit:>5}/{total:<5} {percent(hit, total):5.1f}%" if total else f"{'-':>15}")
        print(f"{source:<28} {cells[0]} {cells[1]}")
    for kind in ("line", "branch"):
        hit, total = totals[kind]
        print(f"total {kind} points: {hit}/{total} {percent(hit, total):.1f}%")

    print(f"exclusions: {len(exclusions)}, removing {sum(e['used'] for e in exclusions)} points")
    for exclusion in exclusions:
        if not exclusion["used"]:
            print(f"{exclusion['where']}: exclusion matches no point")
            errors.append(exclusion["where"])

    print("\nlargest uncovered areas (uncovered points, lines)")
    for count, length, source, first, last in uncovered_areas(kept, options.areas):
        where = f"{source}:{first}" if first == last else f"{source}:{first}-{last}"
        print(f"  {where:<36} {count:>4} {length:>4}")

    # every cover point is listed, and one never hit fails unless it is excluded
    missed = []
    print("\ncover points (hits)")
    for key, entry in sorted(user.items()):
        where = f"{key[1]}:{key[2]}"
        note = ""
        if entry["excluded"]:
            note = f"  excluded ({entry['excluded']['reason']})"
        elif entry["count"] == 0:
            note = "  never hit"
            missed.append(where)
        print(f"  {where:<36} {entry['name']:<36} {entry['count']:>10}{note}")
    if not user:
        print("  none in the coverage data")

    results = []
    for kind in ("line", "branch"):
        hit, total = totals[kind]
        value = percent(hit, total)
        good = total > 0 and value >= options.minimum
        results.append(good)
        print(f"{'pass' if good else 'FAIL'}: {kind} coverage {value:.1f}% (minimum {options.minimum:g}%)")
    if not user:
        results.append(False)
        print("FAIL: no cover points in the coverage data")
    else:
        results.append(not missed)
        if missed:
            print(f"FAIL: {len(missed)} of {len(user)} cover points never hit")
        else:
            print(f"pass: all {len(user)} cover points hit")
    if errors:
        results.append(False)
        print("FAIL: exclusion file has errors")
    print(f"thresholds: {sum(results)} passed, {len(results) - sum(results)} failed")
    return 0 if all(results) else 1


if __name__ == "__main__":
    sys.exit(main())
