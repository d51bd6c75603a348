#!/usr/bin/env python3

import argparse
import collections
import os
import re
import subprocess
import sys

SOURCE = "rtl/"
SKIPPED = ("rtl/macros/",)
KINDS = ("line", "branch")


def parse_point(line):
    # C '<\1key\2value...>' count
    match = re.fullmatch(r"C '(.*)' (\d+)", line)
    if not match:
        return None
    fields = {}
    for item in match.group(1).split("\x01")[1:]:
        key, _, value = item.partition("\x02")
        fields[key] = value
    return fields, int(match.group(2))


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="surrogateescape") as data:
        for number, line in enumerate(data, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            point = parse_point(line)
            if point is None or "f" not in point[0] or "t" not in point[0]:
                raise SystemExit(f"{path}:{number}: unparsed coverage line")
            point[0]["f"] = os.path.normpath(point[0]["f"])
            points.append(point)
    return points


def cover_label(fields):
    # one cover point per label and place inside its checker, over all instances
    inside = re.sub(r"^.*?\.(u_\w+_cov)\b", r"\1", fields.get("h", ""))
    return f"{fields.get('o', '?')} {inside}"


def read_exclusions(path):
    exclusions = {}
    with open(path, encoding="utf-8") as listing:
        for number, line in enumerate(listing, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            key, _, reason = line.partition(" ")
            parts = key.split(":")
            if len(parts) != 3 or not parts[1].isdigit() or not reason.strip():
                raise SystemExit(f"{path}:{number}: expected file:line:point and a reason")
            exclusions[(parts[0], parts[1], parts[2])] = reason.strip()
    return exclusions


def summary(tool, path):
    result = subprocess.run([tool, "--report", "summary", path], capture_output=True, text=True)
    figures = {}
    for kind, hit, total in re.findall(r"^\s*(\w+)\s*:\s*[\d.]+% \(\s*(\d+)/\s*(\d+)\)",
                                       result.stdout, re.M):
        figures[kind] = (int(hit), int(total))
    if result.returncode != 0 or any(kind not in figures for kind in KINDS):
        raise SystemExit(f"no summary from {tool} for {path}:\n{result.stdout}{result.stderr}")
    return figures


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tool", default="verilator_coverage")
    parser.add_argument("--work", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--minimum", type=float, required=True)
    parser.add_argument("--known", help="known issues; a line cover/NAME excuses that cover point")
    parser.add_argument("data", nargs="+")
    args = parser.parse_args()

    missing = [path for path in args.data if not os.path.isfile(path)]
    for path in missing:
        print(f"missing coverage data: {path}")
    if missing:
        return 1

    merged = os.path.join(args.work, "merged.dat")
    result = subprocess.run([args.tool, "--write", merged] + args.data, capture_output=True,
                            text=True)
    if result.returncode != 0 or not os.path.isfile(merged):
        print(f"merge failed:\n{result.stdout}{result.stderr}")
        return 1

    # runs that hit each cover point, named by test
    hit_by = collections.defaultdict(list)
    for path in args.data:
        test = re.sub(r"^coverage_|\.dat$", "", os.path.basename(path))
        for fields, count in read_points(path):
            if fields["t"] == "user" and count:
                label = cover_label(fields)
                if test not in hit_by[label]:
                    hit_by[label].append(test)

    exclusions = read_exclusions(args.exclusions)
    used = collections.Counter()
    kept = collections.OrderedDict()
    covers = collections.OrderedDict()
    for fields, count in read_points(merged):
        name = fields["f"]
        if fields["t"] == "user":
            label = cover_label(fields)
            covers[label] = covers.get(label, 0) + count
            continue
        if not name.startswith(SOURCE) or name.startswith(SKIPPED) or fields["t"] not in KINDS:
            continue
        key = (name, fields.get("l", ""), fields.get("o", ""))
        if key in exclusions:
            used[key] += 1
            continue
        # a point of rtl/ is one place in the source, whichever testbench reached it
        place = tuple(fields.get(field, "") for field in ("f", "l", "n", "t", "o", "S"))
        if place in kept:
            kept[place][1] += count
        else:
            kept[place] = [fields, count]

    filtered = os.path.join(args.work, "rtl.dat")
    with open(filtered, "w", encoding="utf-8", errors="surrogateescape") as out:
        out.write("# SystemC::Coverage-3\n")
        for fields, count in kept.values():
            key = "".join(f"\x01{name}\x02{value}" for name, value in fields.items())
            out.write(f"C '{key}' {count}\n")
    figures = summary(args.tool, filtered)

    # own count per file and kind, checked against the tool's totals
    per_file = collections.defaultdict(lambda: {kind: [0, 0] for kind in KINDS})
    for fields, count in kept.values():
        tally = per_file[fields["f"]][fields["t"]]
        tally[1] += 1
        tally[0] += count > 0
    failed = False
    for kind in KINDS:
        own = (sum(f[kind][0] for f in per_file.values()), sum(f[kind][1] for f in per_file.values()))
        if own != figures[kind]:
            print(f"{kind}: tool summary {figures[kind]} differs from the points read {own}")
            failed = True

    print(f"Coverage of rtl/ over {len(args.data)} runs (RAM macro models, checkers and "
          "testbenches apart)")
    for kind in KINDS:
        hit, total = figures[kind]
        value = percent(hit, total)
        verdict = "pass" if total and value >= args.minimum else "FAIL"
        failed |= verdict != "pass"
        print(f"  {kind:<7}: {value:5.1f}% ({hit}/{total}), minimum {args.minimum:g}%: {verdict}")

    print("\nPer file (lines hit/total, branches hit/total)")
    for name in sorted(per_file):
        tally = per_file[name]
        print(f"  {name:<28} {tally['line'][0]:5}/{tally['line'][1]:<5} "
              f"{percent(*tally['line']):5.1f}%  {tally['branch'][0]:5}/{tally['branch'][1]:<5} "
              f"{percent(*tally['branch']):5.1f}%")

    print(f"\nExclusions ({len(exclusions)})")
    for key, reason in exclusions.items():
        state = f"{used[key]} points" if used[key] else "matches nothing: FAIL"
        failed |= not used[key]
        print(f"  {':'.join(key)} ({state}): {reason}")

    known = {}
    if args.known:
        with open(args.known, encoding="utf-8") as listing:
            for line in listing:
                name, _, reason = line.strip().partition(": ")
                if name.startswith("cover/") and reason:
                    known[name[len("cover/"):]] = reason

    print(f"\nCover points ({len(covers)})")
    if not covers:
        print("  none found in the coverage data: FAIL")
        failed = True
    for label, count in covers.items():
        tests = " ".join(hit_by.get(label, []))
        name = label.split()[0]
        if count == 0 and name in known:
            print(f"  KNOWN {count:8} {label}: {known[name]}")
            continue
        print(f"  {'hit ' if count else 'MISS'} {count:9} {label}: {tests}")
        failed |= count == 0
    unhit = sum(1 for count in covers.values() if count == 0)
    print(f"  {len(covers) - unhit} hit, {unhit} not hit")

    print("\ncoverage gate: " + ("FAIL" if failed else "pass"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
