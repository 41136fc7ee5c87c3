#!/usr/bin/env python3
"""Merge simulation coverage and report line and branch figures of the RTL."""

import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict

REPO = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))

# Decision arms among the line points. The rest ("block") are straight code.
ARM_COMMENTS = {"if", "else", "elsif", "case"}


def parse_point(key):
    fields = {}
    for item in key.split("\x01"):
        if "\x02" in item:
            name, value = item.split("\x02", 1)
            fields[name] = value
    return fields


def source_lines(spec):
    lines = set()
    for part in spec.split(","):
        if "-" in part:
            first, last = part.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_points(dat_file, base):
    """Yield (file, fields, count) for every point of a coverage data file."""
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(dat_file, encoding="latin-1") as handle:
        for text in handle:
            match = pattern.match(text.rstrip("\n"))
            if not match:
                continue
            fields = parse_point(match.group(1))
            path = fields.get("f", "")
            if not os.path.isabs(path):
                path = os.path.join(base, path)
            path = os.path.relpath(os.path.normpath(path), REPO)
            yield path, fields, int(match.group(2))


def read_exclusions(path):
    """Entries of the exclusion file, each under the comment that gives its reason."""
    entries = []
    reason = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if text.startswith("#"):
                reason.append(text.lstrip("#").strip())
                continue
            if not text:
                reason = []
                continue
            words = text.split(None, 2)
            if len(words) != 3 or words[0] not in ("function", "line", "else", "cover"):
                sys.exit(f"{path}:{number}: expected 'function FILE NAME', 'line FILE TEXT', "
                         "'else FILE TEXT' or 'cover FILE NAME'")
            if not " ".join(reason):
                sys.exit(f"{path}:{number}: exclusion without a reason")
            entries.append({"kind": words[0], "file": words[1], "what": words[2],
                            "where": f"{path}:{number}", "lines": set()})
    return entries


def resolve_exclusions(entries):
    """Line numbers of every entry: a whole function, or each line of that text."""
    for entry in entries:
        name = entry["file"]
        try:
            with open(os.path.join(REPO, name), encoding="utf-8") as handle:
                text = handle.read().splitlines()
        except OSError:
            continue
        if entry["kind"] == "cover":
            # A label on a line of its own names the property on the next line
            for number, line in enumerate(text, 1):
                if re.match(r"^\s*" + re.escape(entry["what"]) + r"\s*:", line):
                    entry["lines"] |= {number, number + 1}
            continue
        if entry["kind"] in ("line", "else"):
            entry["lines"] = {n for n, line in enumerate(text, 1)
                              if line.strip() == entry["what"]}
            continue
        start = re.compile(r"^\s*function\b.*\b" + re.escape(entry["what"]) + r"\s*;")
        inside = False
        for number, line in enumerate(text, 1):
            if start.match(line):
                inside = True
            if inside:
                entry["lines"].add(number)
                if re.match(r"^\s*endfunction\b", line):
                    inside = False


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def parse_block(text):
    name, _, folders = text.partition("=")
    parts = folders.split(",")
    if not name or len(parts) != 2 or not all(parts):
        raise argparse.ArgumentTypeError(f"expected NAME=RTL[+RTL...],TESTBENCH, not {text}")
    return name, tuple(parts[0].split("+")), parts[1].rstrip("/") + "/"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dat", nargs="+",
                        help="coverage data files; NAME=FILE counts FILE for block NAME only")
    parser.add_argument("--base", default=".", help="folder the simulator was built from")
    parser.add_argument("--out", required=True, help="folder for the merged data and listings")
    parser.add_argument("--rtl", default="rtl", help="RTL folder, relative to the repository")
    parser.add_argument("--block", type=parse_block, action="append", default=[],
                        help="NAME=RTL[+RTL...],TESTBENCH: RTL files whose paths start with "
                        "one of the RTL prefixes, and the cover points of the testbench "
                        "folder, reported and checked apart from the rest")
    parser.add_argument("--exclude", help="exclusion file")
    parser.add_argument("--threshold", type=float, default=90.0)
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    args = parser.parse_args()

    blocks = {name: (rtl, bench) for name, rtl, bench in args.block}
    sources = []
    for dat in args.dat:
        name, sep, path = dat.partition("=")
        if sep and name in blocks:
            sources.append((name, path))
        else:
            sources.append((None, dat))

    os.makedirs(args.out, exist_ok=True)
    missing = [path for _, path in sources if not os.path.isfile(path)]
    for dat in missing:
        print(f"coverage: no data file {dat}")
    if missing:
        return 1

    # Merge with the simulator's own tool, for annotated sources
    merged = os.path.join(args.out, "merged.dat")
    subprocess.run([args.verilator_coverage, "--write", merged] + [path for _, path in sources],
                   check=True)
    subprocess.run([args.verilator_coverage, "--annotate", os.path.join(args.out, "annotated"),
                    "--annotate-min", "1", merged], check=True, stdout=subprocess.DEVNULL)

    def block_of(path, folder):
        for name, (rtl, bench) in blocks.items():
            if path.startswith(rtl if folder == "rtl" else bench):
                return name
        return None

    # Points of every build and test, keyed without the instance path so
    # that unit and top-level runs of the same source line add up. A file
    # given for one block adds to that block only, so the other figures do
    # not depend on it.
    rtl_folder = args.rtl.rstrip("/") + "/"
    counts = defaultdict(int)
    details = {}
    covers = defaultdict(int)
    base = os.path.abspath(args.base)
    for only, dat in sources:
        for path, fields, count in read_points(dat, base):
            kind = fields.get("t")
            if kind == "user" or fields.get("page", "").startswith("v_user"):
                if only is None or block_of(path, "bench") == only:
                    covers[(path, int(fields.get("l", 0)), fields.get("o", ""))] += count
                continue
            if not path.startswith(rtl_folder):
                continue
            if only is not None and block_of(path, "rtl") != only:
                continue
            comment = fields.get("o", "")
            if kind == "branch":
                arm = True
            elif kind == "line":
                arm = comment in ARM_COMMENTS
            else:
                continue
            key = (path, int(fields.get("l", 0)), fields.get("n", ""), kind, comment)
            counts[key] += count
            details[key] = (arm, source_lines(fields.get("S", fields.get("l", "0"))))
    if not counts:
        sys.exit("coverage: no RTL coverage points in the data files")

    entries = read_exclusions(args.exclude) if args.exclude else []
    resolve_exclusions(entries)
    excluded = defaultdict(set)
    excluded_else = defaultdict(set)
    known_covers = defaultdict(set)
    problems = []
    for entry in entries:
        if not entry["lines"]:
            what = "cover property" if entry["kind"] == "cover" else "line of the RTL"
            problems.append(f"{entry['where']}: exclusion matches no {what}")
        if entry["kind"] == "else":
            excluded_else[entry["file"]] |= entry["lines"]
        elif entry["kind"] == "cover":
            known_covers[entry["file"]] |= entry["lines"]
        else:
            excluded[entry["file"]] |= entry["lines"]

    def is_excluded(key):
        return key[1] in excluded[key[0]] or (key[4] == "else" and key[1] in excluded_else[key[0]])

    # Excluded code must never run, or the exclusion is wrong.
    for key, count in counts.items():
        if count and is_excluded(key):
            problems.append(f"{key[0]}:{key[1]}: excluded, but ran {count} times")

    # Lines: a source line is hit when any point that spans it is hit.
    # Arms: every if, else and case arm and every ?: side is a branch.
    line_hit = defaultdict(dict)
    arms = defaultdict(dict)
    for key, count in counts.items():
        path, line = key[0], key[1]
        arm, lines = details[key]
        if is_excluded(key):
            continue
        if key[3] == "line":
            for number in lines:
                if number not in excluded[path]:
                    line_hit[path][number] = line_hit[path].get(number, False) or count > 0
        if arm:
            arms[path][key] = count > 0

    report = []
    missed = []
    figures = []

    # One table per block: the RTL outside every named block first, under
    # the RTL folder's own name
    files = sorted({key[0] for key in counts})
    groups = [(None, rtl_folder)] + [(name, " ".join(blocks[name][0])) for name in blocks]
    for name, folder in groups:
        members = [path for path in files if block_of(path, "rtl") == name]
        if name is not None:
            report.append("")
            report.append(f"block {name} ({folder})")
        totals = [0, 0, 0, 0]
        report.append(f"{'file':<28} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}")
        for path in members:
            lines_total = len(line_hit[path])
            lines_hit = sum(line_hit[path].values())
            arms_total = len(arms[path])
            arms_hit = sum(arms[path].values())
            totals = [totals[0] + lines_hit, totals[1] + lines_total,
                      totals[2] + arms_hit, totals[3] + arms_total]
            report.append(f"{os.path.relpath(path, args.rtl):<28} {lines_hit:>6}/{lines_total:<6} "
                          f"{percent(lines_hit, lines_total):>6.1f} {arms_hit:>6}/{arms_total:<6} "
                          f"{percent(arms_hit, arms_total):>6.1f}")
            for number in sorted(n for n, hit in line_hit[path].items() if not hit):
                missed.append(f"{path}:{number}: line")
            for key in sorted(k for k, hit in arms[path].items() if not hit):
                missed.append(f"{path}:{key[1]}:{key[2]}: {key[4]} arm")
        line_percent = percent(totals[0], totals[1])
        branch_percent = percent(totals[2], totals[3])
        report.append(f"{'total':<28} {totals[0]:>6}/{totals[1]:<6} {line_percent:>6.1f} "
                      f"{totals[2]:>6}/{totals[3]:<6} {branch_percent:>6.1f}")
        figures.append((name, line_percent, branch_percent, totals[1]))
        chosen = [entry for entry in entries if entry["kind"] in ("function", "line", "else")
                  and block_of(entry["file"], "rtl") == name]
        if chosen:
            lines = sum(len(entry["lines"]) for entry in chosen if entry["kind"] != "else")
            arms_out = sum(len(entry["lines"]) for entry in chosen if entry["kind"] == "else")
            report.append(f"excluded: {lines} source lines and {arms_out} else arms by "
                          f"{len(chosen)} entries of {args.exclude}")

    # Cover properties and covergroups of the testbench and checkers, in the
    # same groups
    for name, _ in groups:
        chosen = sorted(key for key in covers if block_of(key[0], "bench") == name)
        report.append("")
        report.append(f"{'cover point' if name is None else 'cover point, block ' + name:<44} "
                      f"{'hits':>10}")
        for key in chosen:
            known = key[1] in known_covers[key[0]]
            note = "  (known issue)" if known and not covers[key] else ""
            report.append(f"{key[0] + ':' + str(key[1]):<44} {covers[key]:>10}  {key[2]}{note}")
            if not covers[key] and not known:
                problems.append(f"{key[0]}:{key[1]}: cover point {key[2]} never hit")
            if covers[key] and known:
                report.append(f"{'':<44} {'':>10}  hit, so its known-issue entry can go")
        if not chosen:
            problems.append("no cover points in the data files" if name is None
                            else f"no cover points of block {name} in the data files")

    with open(os.path.join(args.out, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(report) + "\n")
    with open(os.path.join(args.out, "missed.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(missed) + ("\n" if missed else ""))
    print("\n".join(report))
    print(f"coverage: {len(missed)} missed lines and arms listed in "
          f"{os.path.join(args.out, 'missed.txt')}")

    for problem in problems:
        print(f"coverage: {problem}")
    failed = bool(problems)
    for name, line_percent, branch_percent, lines_total in figures:
        where = "" if name is None else f" of block {name}"
        if not lines_total:
            print(f"coverage: no RTL lines{where} in the data files")
            failed = True
        for kind, value in (("line", line_percent), ("branch", branch_percent)):
            if value < args.threshold:
                print(f"coverage: {kind} coverage{where} {value:.1f}% is below {args.threshold:g}%")
                failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
