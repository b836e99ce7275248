#!/usr/bin/env python3
import argparse
import collections
import os
import re
import subprocess
import sys

LIMIT = 90.0
POINT = re.compile(r"^C '(.*)' (\d+)$")


def parse_dat(path, errors):
    points = []
    with open(path, encoding="latin-1") as dat:
        for number, text in enumerate(dat, 1):
            text = text.rstrip("\n")
            if number == 1 and text.startswith("# SystemC::Coverage"):
                continue
            match = POINT.match(text)
            if not match:
                errors.append(f"{path}:{number}: unparsed line")
                continue
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def design_file(name):
    return (name.startswith("rtl/") and not name.startswith("rtl/lib/sim/")
            and not name.endswith("_sva.sv"))


def unit_of(name):
    return name.split("/")[1]


def body_lines(fields):
    lines = set()
    for part in fields.get("S", "").split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_exclusions(path, root, errors):
    # code rows: file, text found in the line, reason
    excluded = collections.defaultdict(dict)
    rows = []
    with open(path) as table:
        for number, text in enumerate(table, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = [field.strip() for field in text.split("|")]
            if fields[0] == "test":
                if len(fields) != 3 or not fields[2]:
                    errors.append(f"{path}:{number}: a test row needs a name and a reason")
                continue
            if fields[0] != "code" or len(fields) != 4 or not fields[3]:
                errors.append(f"{path}:{number}: unparsed row")
                continue
            _, name, pattern, reason = fields
            try:
                with open(os.path.join(root, name)) as source:
                    found = [n for n, line in enumerate(source, 1) if pattern in line]
            except OSError:
                found = []
            if not found:
                errors.append(f"{path}:{number}: no line of {name} holds '{pattern}'")
            for line in found:
                excluded[name][line] = reason
            rows.append((name, pattern, reason, found))
    return excluded, rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--list", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--doc", required=True)
    args = parser.parse_args()
    errors = []
    out = args.out

    # one data file per test that ran to its end
    rows = []
    with open(args.list) as table:
        for text in table:
            fields = text.split()
            if fields and not fields[0].startswith("#"):
                rows.append((fields[0], fields[1], fields[2], len(fields) > 3 and fields[3] == "xfail"))
    dats = {}
    for bench, test, seed, xfail in rows:
        path = os.path.join(out, "dat", f"{bench}.{test}.{seed}.dat")
        if os.path.exists(path):
            dats[f"{bench}/{test}/{seed}"] = path
        elif not xfail:
            errors.append(f"no coverage data from {bench}/{test} seed {seed}")
    if not dats:
        errors.append("no coverage data at all")
        print("\n".join(errors))
        return 1

    merged = os.path.join(out, "merged.dat")
    info = os.path.join(out, "coverage.info")
    tool = subprocess.run(["verilator_coverage", "--write", merged, "--write-info", info]
                          + sorted(dats.values()), capture_output=True, text=True)
    if tool.returncode != 0 or not os.path.exists(info):
        errors.append("verilator_coverage failed: " + tool.stderr.strip()[-500:])
        print("\n".join(errors))
        return 1

    excluded, exclusion_rows = read_exclusions(args.exclusions, args.root, errors)

    # every point of the design, summed over instances
    points = {}
    for fields, count in parse_dat(merged, errors):
        name = fields.get("f", "")
        if fields.get("t") not in ("line", "branch") or not design_file(name):
            continue
        key = (name, int(fields["l"]), int(fields["n"]), fields["t"], fields.get("o", ""))
        entry = points.setdefault(key, [0, body_lines(fields)])
        entry[0] += count

    # a branch arm is left out when an excluded line is in its body, or is its own line when
    # it has no body, and a line when it is excluded or in the body of such an arm
    table = collections.defaultdict(lambda: [0, 0, 0, 0, 0, 0])
    missed_branches = collections.defaultdict(list)
    out_lines = collections.defaultdict(set)
    for name, marks in excluded.items():
        out_lines[name].update(marks)
    for (name, line, column, kind, arm), (count, body) in points.items():
        if kind != "branch" and arm == "block":
            continue
        entry = table[unit_of(name)]
        marks = excluded.get(name, {})
        if any(number in marks for number in (body or {line})):
            out_lines[name].update(body)
            entry[5] += 1
            continue
        entry[3] += 1
        if count:
            entry[4] += 1
        else:
            missed_branches[name].append(f"{line}:{arm}")
    line_hit = {}
    line_out = set()
    for (name, line, column, kind, arm), (count, body) in points.items():
        for number in body:
            if number in out_lines[name]:
                line_out.add((name, number))
            else:
                line_hit[(name, number)] = line_hit.get((name, number), False) or count > 0
    missed_lines = collections.defaultdict(list)
    for (name, number), hit in line_hit.items():
        entry = table[unit_of(name)]
        entry[0] += 1
        if hit:
            entry[1] += 1
        else:
            missed_lines[name].append(number)
    for name, number in line_out - set(line_hit):
        table[unit_of(name)][2] += 1

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    report = []
    report.append(f"{'unit':<6} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6} {'excluded':>9}")
    total = [0] * 6
    low = []
    for unit in sorted(table):
        entry = table[unit]
        total = [a + b for a, b in zip(total, entry)]
        line_pct = percent(entry[1], entry[0])
        branch_pct = percent(entry[4], entry[3])
        report.append(f"{unit:<6} {entry[1]:>7}/{entry[0]:<7} {line_pct:>6.1f} "
                      f"{entry[4]:>7}/{entry[3]:<7} {branch_pct:>6.1f} {entry[2]:>4}/{entry[5]:<4}")
        if line_pct < LIMIT or branch_pct < LIMIT:
            low.append(unit)
    line_pct = percent(total[1], total[0])
    branch_pct = percent(total[4], total[3])
    report.append(f"{'all':<6} {total[1]:>7}/{total[0]:<7} {line_pct:>6.1f} "
                  f"{total[4]:>7}/{total[3]:<7} {branch_pct:>6.1f} {total[2]:>4}/{total[5]:<4}")
    if line_pct < LIMIT or branch_pct < LIMIT:
        low.append("all")

    with open(os.path.join(out, "missed.txt"), "w") as missed:
        for name in sorted(set(missed_lines) | set(missed_branches)):
            missed.write(f"{name}\n")
            if missed_lines[name]:
                missed.write("  lines " + " ".join(map(str, sorted(missed_lines[name]))) + "\n")
            if missed_branches[name]:
                missed.write("  branches " + " ".join(sorted(missed_branches[name],
                             key=lambda b: int(b.split(":")[0]))) + "\n")

    # cover points of the bound modules, with the tests that hit each one
    hits = collections.OrderedDict()
    tests_of = collections.defaultdict(list)
    for run, path in sorted(dats.items()):
        seen = collections.Counter()
        for fields, count in parse_dat(path, errors):
            if not fields.get("f", "").startswith("dv/cov/"):
                continue
            module = fields.get("page", "").split("/", 1)[-1]
            if fields.get("t") == "user":
                point = f"{module}.{fields.get('o', '')}"
            elif fields.get("t") == "covergroup":
                point = fields.get("h", "")
            else:
                continue
            seen[point] += count
        for point, count in seen.items():
            hits[point] = hits.get(point, 0) + count
            if count:
                tests_of[point].append(run)
    if not hits:
        errors.append("no cover point in the data")

    with open(args.doc) as doc:
        documented = doc.read()
    points = []
    for point in sorted(hits):
        short = point.split(".", 1)[1]
        runs = tests_of[point]
        names = sorted({"/".join(run.split("/")[:2]) for run in runs})
        points.append(f"{point:<48} {hits[point]:>9} {len(runs):>4}  {' '.join(names[:6])}"
                      + (" ..." if len(names) > 6 else ""))
        if not hits[point]:
            errors.append(f"cover point {point} was not hit")
        if f"``{short}``" not in documented:
            errors.append(f"cover point {point} is not named in the verification document")

    with open(os.path.join(out, "summary.txt"), "w") as summary:
        summary.write("\n".join(report) + "\n\n")
        summary.write(f"{'cover point':<48} {'hits':>9} {'runs':>4}  tests\n")
        summary.write("\n".join(points) + "\n\n")
        for name, pattern, reason, found in exclusion_rows:
            summary.write(f"excluded {name}:{','.join(map(str, found))} '{pattern}': {reason}\n")
    print("\n".join(report))
    print()
    print(f"{'cover point':<48} {'hits':>9} {'runs':>4}  tests")
    print("\n".join(points))
    print(f"\nmissed lines and branches: {os.path.join(out, 'missed.txt')}")

    for unit in low:
        errors.append(f"{unit}: lines or branches below {LIMIT:.0f}%")
    for error in errors[:50]:
        print("coverage:", error)
    if len(errors) > 50:
        print(f"coverage: {len(errors) - 50} more")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
