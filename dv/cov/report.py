#!/usr/bin/env python3
import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

THRESHOLD = 90.0
ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
COVER_USE = re.compile(r"`CPH_COVER\s*\(\s*(\w+)")


def read_points(path, rtl):
    points = defaultdict(int)
    for text in path.read_text(errors="replace").splitlines():
        match = re.match(r"C '(.*)' (\d+)$", text)
        if not match:
            continue
        fields = dict(re.findall("\x01([^\x02]+)\x02([^\x01]*)", match.group(1)))
        source = Path(fields.get("f", "")).resolve()
        if rtl not in source.parents:
            continue
        span = []
        for part in fields.get("S", "").split(","):
            if part:
                first, _, last = part.partition("-")
                span += range(int(first), int(last or first) + 1)
        key = (
            source.relative_to(rtl.parent).as_posix(),
            int(fields["l"]),
            int(fields.get("n", 0)),
            fields["page"].split("/")[0],
            fields.get("o", ""),
            tuple(span),
        )
        points[key] += int(match.group(2))
    return points


def read_exclusions(path, root):
    rules = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 2)
        if len(parts) < 3:
            sys.exit(f"{path.name}:{number}: every exclusion needs a file, lines and a reason")
        pattern, lines, _ = parts
        files = sorted(
            p.relative_to(root).as_posix() for p in root.glob(pattern) if p.is_file()
        )
        selected = defaultdict(set)
        for name in files:
            source = (root / name).read_text().splitlines()
            if lines == "all":
                selected[name] = set(range(1, len(source) + 1))
            elif lines.startswith("/") and lines.endswith("/"):
                regex = re.compile(lines[1:-1])
                selected[name] = {i for i, s in enumerate(source, 1) if regex.search(s)}
            else:
                first, _, last = lines.partition("-")
                selected[name] = set(range(int(first), int(last or first) + 1))
        rules.append((f"{path.name}:{number}", selected, lines == "all"))
    return rules


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("tests", type=Path, nargs="+")
    args = parser.parse_args()
    root = args.root.resolve()
    rtl = root / "rtl"
    status = 0

    # test folders
    print(f"{'test folder':<16} {'exit':>4}  coverage files")
    data = []
    for folder in args.tests:
        rc_file = folder.with_suffix(".rc")
        rc = rc_file.read_text().strip() if rc_file.exists() else "?"
        found = sorted(folder.rglob("coverage.dat"))
        data += found
        print(f"{folder.name:<16} {rc:>4}  {len(found)}")
        if not found:
            print(f"{folder.name}: no coverage data (log {folder}.log)")
            status = 1
    if not data:
        sys.exit("coverage: nothing to merge")
    failing = [f.name for f in args.tests if f.with_suffix(".rc").exists()
               and f.with_suffix(".rc").read_text().strip() != "0"]
    if failing:
        print(f"tests failed in {', '.join(failing)}, their coverage counts what ran")

    # merge
    merged = args.out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(d) for d in data],
                   check=True, stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--write-info", str(args.out / "coverage.info"),
                    str(merged)], check=True, stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate", str(args.out / "annotate"),
                    "--annotate-all", str(merged)], check=True, stdout=subprocess.DEVNULL)
    points = read_points(merged, rtl)

    # lines, each judged by the innermost block that holds it
    # an arm without statements (an empty else) has no span and holds no line
    owner = {}
    for key, count in points.items():
        name, _, _, page, _, span = key
        if page not in ("v_line", "v_branch") or not span:
            continue
        width = span[-1] - span[0]
        for number in span:
            best = owner.get((name, number))
            if best is None or width < best[0] or (width == best[0] and count > best[1]):
                owner[(name, number)] = (width, count)
    lines = {k: v[1] for k, v in owner.items()}
    branches = {k: c for k, c in points.items() if k[4] in ARMS and k[3] in ("v_line", "v_branch")}

    # exclusions: a selected line takes the innermost arm that holds it, with the arm's body
    arms = defaultdict(list)
    for key in branches:
        for number in key[5] or (key[1],):
            arms[(key[0], number)].append(key)
    excluded = set()
    excluded_arms = set()
    whole = set()
    seen = {k[0] for k in points}
    for rule, selected, all_lines in read_exclusions(root / "dv/cov/exclusions", root):
        hits = {(n, l) for n, chosen in selected.items() for l in chosen}
        used = hits & (set(lines) | set(arms))
        for name, number in used:
            if arms[(name, number)]:
                arm = min(arms[(name, number)], key=lambda k: len(k[5]))
                excluded_arms.add(arm)
                excluded |= {(name, n) for n in arm[5]}
        if all_lines:
            whole |= set(selected)
            excluded_arms |= {k for k in branches if k[0] in selected}
        if not used and not (all_lines and set(selected) - seen):
            print(f"{rule}: exclusion matches no coverage point")
            status = 1
        excluded |= used

    # per unit
    def unit(name):
        return name.split("/")[1]

    table = defaultdict(lambda: [0, 0, 0, 0, 0, 0])
    missed = []
    for (name, number), count in lines.items():
        row = table[unit(name)]
        if (name, number) in excluded:
            row[4] += 1
            continue
        row[0] += count > 0
        row[1] += 1
        if not count:
            missed.append((name, number, "line"))
    for key, count in branches.items():
        row = table[unit(key[0])]
        if key in excluded_arms:
            row[5] += 1
            continue
        row[2] += count > 0
        row[3] += 1
        if not count:
            missed.append((key[0], key[1], f"branch {key[4]} col {key[2]}"))

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    def show(name, row):
        print(f"{name:<8} {f'{row[0]}/{row[1]}':>11} {percent(row[0], row[1]):>6.1f} "
              f"{f'{row[2]}/{row[3]}':>11} {percent(row[2], row[3]):>6.1f} "
              f"{f'{row[4]}/{row[5]}':>13}")

    print()
    print(f"{'unit':<8} {'lines':>11} {'%':>6} {'branches':>11} {'%':>6} {'excluded l/b':>13}")
    total = [0, 0, 0, 0, 0, 0]
    for name in sorted(table):
        total = [a + b for a, b in zip(total, table[name])]
        show(name, table[name])
    show("total", total)
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])

    # modules with procedural code that no test built
    for source in sorted(rtl.rglob("*.sv")):
        name = source.relative_to(root).as_posix()
        procedural = re.search(r"^\s*always", source.read_text(), re.M)
        if procedural and name not in seen and name not in whole:
            print(f"{name}: no coverage point, no test simulates this module")
            status = 1

    # cover points
    covers = defaultdict(int)
    for key, count in points.items():
        if key[3] == "v_user":
            covers[(key[0], key[1], key[4].split(".")[-1])] += count
    for source in sorted(rtl.rglob("*.sv")):
        name = source.relative_to(root).as_posix()
        for number, text in enumerate(source.read_text().splitlines(), 1):
            for label in COVER_USE.findall(text):
                if not any(k[0] == name and k[2] == label for k in covers):
                    covers[(name, number, label)] += 0
    print()
    print(f"{'cover point':<60} {'hits':>10}")
    for (name, number, label), count in sorted(covers.items()):
        print(f"{name + ':' + str(number) + ' ' + label:<60} {count or 'never':>10}")
    never = [k for k, c in covers.items() if not c]
    print(f"cover points: {len(covers) - len(never)} of {len(covers)} hit")
    if not covers:
        print("no CPH_COVER property found in rtl/")
        status = 1

    with open(args.out / "missed.txt", "w") as out:
        for name, number, kind in sorted(missed):
            out.write(f"{name}:{number} {kind}\n")

    # verdict
    print(f"\ncoverage: lines {line_percent:.1f}%, branches {branch_percent:.1f}% "
          f"(target {THRESHOLD:.0f}%), missed items in {args.out / 'missed.txt'}, "
          f"annotated sources in {args.out / 'annotate'}")
    if line_percent < THRESHOLD or branch_percent < THRESHOLD:
        print("coverage: FAILED, below target")
        status = 1
    if never:
        print(f"coverage: FAILED, {len(never)} cover points never hit")
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
