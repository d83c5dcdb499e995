import argparse
import csv
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
THRESHOLD = 90.0

# each block has its own file list, exclusions, cover points and report folder
BLOCKS = {
    "turbo": ("atd.f", "exclusions.tsv", "cover_points.tsv", "."),
    "ldpc": ("atd_ldpc.f", "ldpc_exclusions.tsv", "ldpc_cover_points.tsv", "ldpc"),
}


def read_tsv(path):
    with open(path, newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def rtl_files(root, filelist):
    files = []
    path = root / "rtl" / filelist
    for line in path.read_text().splitlines() if path.exists() else []:
        line = line.split("//")[0].strip()
        if line and not line.startswith("+"):
            files.append(line)
    return files


def line_set(text):
    lines = set()
    for part in text.split(","):
        if part:
            first, _, last = part.partition("-")
            lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(path):
    # a record is C '<key><value>...' count, keys and values separated by \001 and \002
    points = []
    for line in path.read_text().splitlines():
        match = re.match(r"C '(.*)' (\d+)$", line)
        if match:
            fields = dict(item.split("\002", 1) for item in match.group(1).split("\001") if item)
            points.append((fields, int(match.group(2))))
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def source_files(path, root):
    names = set()
    for fields, _ in read_points(path):
        name = Path(fields["f"]).resolve()
        if name.is_relative_to(root):
            names.add(str(name.relative_to(root)))
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", type=Path, default=REPO, help="tree whose rtl/ was simulated")
    parser.add_argument("--build", type=Path, default=REPO / "build" / "coverage")
    parser.add_argument("--block", choices=[*BLOCKS, "all"], default="all")
    args = parser.parse_args()
    root = args.root.resolve()
    build = args.build.resolve()
    blocks = list(BLOCKS) if args.block == "all" else [args.block]

    # a data file belongs to every block whose file list holds all of its listed files, so the
    # unit benches of shared files count for both
    dats = sorted((build / "dat").glob("*.dat"))
    lists = {block: set(rtl_files(root, BLOCKS[block][0])) for block in BLOCKS}
    listed = set().union(*lists.values())
    data = {block: [] for block in BLOCKS}
    for dat in dats:
        names = source_files(dat, root) & listed
        for block, files in lists.items():
            if names and names <= files:
                data[block].append(dat)

    failed = False
    for block in blocks:
        errors = report(block, root, build, data[block])
        print("\n".join(errors or ["pass"]), "\n")
        failed |= bool(errors)
    return 1 if failed else 0


def report(block, root, build, dats):
    filelist, exclusion_file, point_file, folder = BLOCKS[block]
    out_dir = build / folder
    errors = []

    # inputs
    files = rtl_files(root, filelist)
    if not files:
        return [f"rtl/{filelist} is missing or lists no files"]
    if not dats:
        return [f"no coverage data of rtl/{filelist} in {build / 'dat'}, run the tests first"]
    newest_rtl = max((root / name).stat().st_mtime for name in files)
    stale = [dat.name for dat in dats if dat.stat().st_mtime < newest_rtl]
    if stale:
        errors.append(f"{len(stale)} coverage files are older than the rtl, e.g. {stale[0]}")
    exclusions = read_tsv(REPO / "dv" / "coverage" / exclusion_file)
    cover_points = read_tsv(REPO / "dv" / "coverage" / point_file)

    out_dir.mkdir(parents=True, exist_ok=True)
    merged = out_dir / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, dats)], check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(out_dir / "annotated"), "--annotate-min",
                    "1", str(merged)], check=True, stdout=subprocess.DEVNULL)

    # points of the same source location are summed over parameter sets and instances
    counts = defaultdict(int)
    lines_of = {}
    user = defaultdict(int)
    for fields, count in read_points(merged):
        if fields["t"] == "user":
            module = fields["page"].split("/", 1)[1].split("__")[0]
            user[module, fields["o"]] += count
            continue
        if fields["t"] not in ("line", "branch"):
            continue
        path = Path(fields["f"]).resolve()
        if not path.is_relative_to(root):
            continue
        key = (str(path.relative_to(root)), int(fields["l"]), fields["n"], fields["o"])
        counts[key] += count
        lines_of[key] = line_set(fields.get("S", ""))

    excluded = defaultdict(set)
    for row in exclusions:
        excluded[row["file"]] |= line_set(row["lines"])
        if not row["reason"].strip():
            errors.append(f"exclusion {row['file']}:{row['lines']} gives no reason")

    # line and branch tallies per file, where a branch is every arm of an if, case or ?:
    line_hits = defaultdict(lambda: defaultdict(int))
    branches = defaultdict(list)
    used = defaultdict(set)
    reached = []
    for key, count in counts.items():
        name, line, _, kind = key
        if name not in files:
            continue
        # an arm is excluded by the lines of its body, or by its own line when it has none
        spans = lines_of[key] or {line}
        body = spans - {line}
        skip = excluded.get(name, set())
        if (body <= skip) if body else (line in skip):
            used[name] |= {line} | spans
            if count:
                reached.append(f"{name}:{line}: {kind} reached {count} times")
            continue
        for span in spans - skip:
            line_hits[name][span] = max(line_hits[name][span], count)
        if kind != "block":
            branches[name].append((line, kind, count))
    for name, lines in excluded.items():
        if not lines & used[name]:
            errors.append(f"exclusion {name}:{min(lines)} matches no coverage point")

    out = [f"Code coverage of rtl/{filelist}", f"{len(dats)} coverage files in {build / 'dat'}", ""]
    out.append(f"{'file or unit':40} {'lines':>19} {'branches':>19}")
    tallies = {}
    for name in files:
        lines = line_hits[name].values()
        arms = [count for _, _, count in branches[name]]
        tallies[name] = [sum(1 for c in lines if c), len(lines), sum(1 for c in arms if c), len(arms)]
    units = defaultdict(lambda: [0, 0, 0, 0])
    for name, tally in tallies.items():
        unit = str(Path(name).parent)
        units[unit] = [a + b for a, b in zip(units[unit], tally)]
    units["total"] = [sum(column) for column in zip(*tallies.values())]
    for group in (tallies, units):
        for name, tally in group.items():
            out.append(f"{name:40} {tally[0]:6}/{tally[1]:<6} {percent(*tally[:2]):5.1f} "
                       f"{tally[2]:6}/{tally[3]:<6} {percent(*tally[2:]):5.1f}")
        out.append("")
    line_total = percent(*units["total"][:2])
    branch_total = percent(*units["total"][2:])
    if line_total < THRESHOLD:
        errors.append(f"line coverage {line_total:.1f} % is below {THRESHOLD:.0f} %")
    if branch_total < THRESHOLD:
        errors.append(f"branch coverage {branch_total:.1f} % is below {THRESHOLD:.0f} %")

    out.append("Cover points")
    for row in cover_points:
        hits = user.get((row["module"], row["name"]))
        out.append(f"{row['module'] + '.' + row['name']:48} {'missing' if hits is None else hits}")
        if not hits:
            errors.append(f"cover point {row['module']}.{row['name']} "
                          f"{'is not in the data' if hits is None else 'was never hit'}")

    out += ["", "Uncovered lines"]
    for name in files:
        source = (root / name).read_text().splitlines()
        for line in sorted(n for n, c in line_hits[name].items() if not c):
            out.append(f"{name}:{line}: {source[line - 1].strip()}")
    out += ["", "Uncovered branches"]
    for name in files:
        for line, kind, count in sorted(branches[name]):
            if not count:
                out.append(f"{name}:{line}: {kind}")

    # random initial state can drive a defensive default before the first reset
    out += ["", "Excluded but reached", *reached]
    out += ["", "Result: " + ("pass" if not errors else "fail"), *errors]
    (out_dir / "report.txt").write_text("\n".join(out) + "\n")
    print("\n".join(out[: out.index("Cover points")]))
    print(f"report in {out_dir / 'report.txt'}")
    return errors


if __name__ == "__main__":
    sys.exit(main())
