#!/usr/bin/env python3
import argparse
import os
import re
import subprocess
import sys

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
ARMS = ("if", "elsif", "else", "case")
TERNARY = ("cond_then", "cond_else")
COVER_FILE = "dv/tb/gfh_tb_cover.sv"


def fail(errors, message):
    errors.append(message)
    print("ERROR " + message)


def expected_tests(root):
    # Tests listed as known issues in the README may fail, as in dv/run_tests.sh, and write no data
    known = set()
    with open(os.path.join(root, "README.md")) as readme:
        for raw in readme:
            match = re.match(r"- `test:([A-Za-z0-9_]*)`", raw)
            if match:
                known.add(match.group(1))
    names = []
    with open(os.path.join(root, "dv/tb/tests.list")) as listing:
        for raw in listing:
            text = raw.split("#", 1)[0].strip()
            if text and text.split()[0] not in known:
                names.append(text.split()[0])
    unit_dir = os.path.join(root, "dv/unit")
    names += sorted(d for d in os.listdir(unit_dir) if os.path.isdir(os.path.join(unit_dir, d)))
    return names


def check_runs(logs, names, errors):
    summary = os.path.join(logs, "summary.txt")
    if not os.path.isfile(summary):
        fail(errors, f"{summary} missing, so the test verdicts are unknown")
        return
    verdicts = {}
    with open(summary) as listing:
        for raw in listing:
            parts = raw.split()
            if len(parts) >= 2:
                verdicts[parts[1]] = parts[0]
    for name in names:
        if verdicts.get(name) != "PASS":
            fail(errors, f"test {name} {'did not run' if name not in verdicts else 'failed'}")


POINT_LINE = re.compile(r"C '(.*)' (\d+)")


def data_lines(path, errors):
    with open(path, encoding="utf-8", errors="replace") as data:
        header = data.readline().rstrip("\n")
        if header != "# SystemC::Coverage-3":
            fail(errors, f"{path}: unexpected first line {header!r}")
        for number, raw in enumerate(data, start=2):
            match = POINT_LINE.fullmatch(raw.rstrip("\n"))
            if not match:
                fail(errors, f"{path}:{number}: line not parsed")
                continue
            yield number, match


def parse_data(path, errors):
    points = []
    for number, match in data_lines(path, errors):
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        if not {"f", "l", "n", "page", "o", "h"} <= fields.keys():
            fail(errors, f"{path}:{number}: point without file, line, page or comment")
            continue
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def source_lines(spec):
    lines = set()
    for part in filter(None, spec.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_waivers(path, root, errors):
    waivers = []
    with open(os.path.join(root, path)) as listing:
        for number, raw in enumerate(listing, start=1):
            if not raw.strip():
                continue
            parts = [part.strip() for part in raw.rstrip("\n").split("|")]
            if len(parts) != 4 or not all(parts):
                fail(errors, f"{path}:{number}: expected 'file | point | source text | reason'")
                continue
            file_name, kind, text, reason = parts
            if kind == "cover" and file_name == COVER_FILE:
                pass
            elif not file_name.startswith("rtl/") or not os.path.isfile(os.path.join(root, file_name)):
                fail(errors, f"{path}:{number}: {file_name} is not an RTL file")
                continue
            elif kind != "*" and kind not in ("block",) + ARMS + TERNARY:
                fail(errors, f"{path}:{number}: unknown point kind {kind}")
                continue
            waivers.append({"line": number, "file": file_name, "kind": kind, "text": text,
                            "reason": reason, "points": 0})
    return waivers


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="folder of per-test coverage files")
    parser.add_argument("--out", required=True, help="folder for the merged data and annotation")
    parser.add_argument("--logs", help="folder of the test logs, by default logs next to --data")
    parser.add_argument("--waivers", default="dv/coverage_waivers.txt")
    parser.add_argument("--root", default=".")
    args = parser.parse_args()
    errors = []

    # INPUTS
    names = expected_tests(args.root)
    check_runs(args.logs or os.path.join(os.path.dirname(os.path.abspath(args.data)), "logs"), names,
               errors)
    files = []
    for name in names:
        path = os.path.join(args.data, name + ".dat")
        if os.path.isfile(path):
            files.append(path)
        else:
            fail(errors, f"coverage file of {name} missing")
    if not files:
        print("FAIL coverage: no coverage data")
        return 1
    # verilator_coverage skips lines that it cannot read, so every input is read here first
    for path in files:
        for _ in data_lines(path, errors):
            pass
    os.makedirs(args.out, exist_ok=True)
    merged = os.path.join(args.out, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + files, check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.out, "annotated"),
                    "--annotate-all", "--annotate-points", merged], check=True, cwd=args.root,
                   stdout=subprocess.DEVNULL)
    points = parse_data(merged, errors)
    waivers = read_waivers(args.waivers, args.root, errors)

    # SOURCE POINTS, MERGED OVER INSTANCES
    texts = {}
    design = {}
    cover = {}
    cover_waivers = {w["text"]: w for w in waivers if w["kind"] == "cover"}
    for point in points:
        file_name = point["f"]
        if point["page"].startswith("v_user/"):
            if file_name == COVER_FILE:
                name = point["h"].split(".u_cover.", 1)[-1]
                cover[name] = cover.get(name, 0) + point["count"]
            continue
        if not file_name.startswith("rtl/"):
            continue
        if not point["page"].startswith(("v_line/", "v_branch/")):
            fail(errors, f"{file_name}:{point['l']}: unknown coverage page {point['page']}")
            continue
        key = (file_name, int(point["l"]), int(point["n"]), point["o"])
        entry = design.setdefault(key, {"count": 0, "lines": source_lines(point.get("S", ""))})
        entry["count"] += point["count"]

    for key in list(design):
        file_name, line, _, kind = key
        if file_name not in texts:
            with open(os.path.join(args.root, file_name), encoding="utf-8") as source:
                texts[file_name] = source.read().split("\n")
        text = texts[file_name][line - 1].strip() if line <= len(texts[file_name]) else ""
        for waiver in waivers:
            if waiver["file"] == file_name and waiver["kind"] in ("*", kind) and waiver["text"] in text:
                waiver["points"] += 1
                if design[key]["count"] != 0:
                    fail(errors, f"excluded point {file_name}:{line} {kind} was hit, so its exclusion "
                         "is wrong")
                del design[key]
                break
    for waiver in waivers:
        if waiver["kind"] != "cover" and waiver["points"] == 0:
            fail(errors, f"{args.waivers}:{waiver['line']}: exclusion matches no coverage point")

    # FIGURES PER UNIT
    units = {}
    for (file_name, line, column, kind), entry in sorted(design.items()):
        unit = units.setdefault(file_name.split("/")[1],
                                {"lines": {}, "arms": [0, 0], "ternary": [0, 0], "missed": []})
        hit = entry["count"] > 0
        if kind in TERNARY:
            unit["ternary"][0] += hit
            unit["ternary"][1] += 1
            continue
        for source_line in entry["lines"]:
            unit["lines"][(file_name, source_line)] = unit["lines"].get((file_name, source_line),
                                                                        False) or hit
        if kind in ARMS:
            unit["arms"][0] += hit
            unit["arms"][1] += 1
        if not hit:
            unit["missed"].append(f"{file_name}:{line}:{column} {kind}")

    with open(os.path.join(args.out, "missed.txt"), "w") as missed:
        for name in sorted(units):
            for item in units[name]["missed"]:
                missed.write(item + "\n")

    print(f"{'unit':10} {'lines':>18} {'branches':>18} {'ternary arms':>18}")
    totals = [0, 0, 0, 0, 0, 0]
    for name in sorted(units):
        unit = units[name]
        line_hit = sum(unit["lines"].values())
        line_all = len(unit["lines"])
        row = [line_hit, line_all, unit["arms"][0], unit["arms"][1], unit["ternary"][0],
               unit["ternary"][1]]
        totals = [a + b for a, b in zip(totals, row)]
        print(f"{name:10} {row[0]:6}/{row[1]:5} {percent(row[0], row[1]):5.1f}%"
              f" {row[2]:6}/{row[3]:5} {percent(row[2], row[3]):5.1f}%"
              f" {row[4]:6}/{row[5]:5} {percent(row[4], row[5]):5.1f}%")
    line_pct = percent(totals[0], totals[1])
    branch_pct = percent(totals[2], totals[3])
    print(f"{'total':10} {totals[0]:6}/{totals[1]:5} {line_pct:5.1f}%"
          f" {totals[2]:6}/{totals[3]:5} {branch_pct:5.1f}%"
          f" {totals[4]:6}/{totals[5]:5} {percent(totals[4], totals[5]):5.1f}%")
    code_waivers = [w for w in waivers if w["kind"] != "cover"]
    print(f"excluded: {sum(w['points'] for w in code_waivers)} points by {len(code_waivers)} exclusions")
    for waiver in code_waivers:
        print(f"  {waiver['points']:3} {waiver['file']}: {waiver['text']}")
    if totals[1] == 0 or totals[3] == 0:
        fail(errors, "no line or branch points of rtl/ in the coverage data")
    if line_pct < LINE_TARGET:
        fail(errors, f"line coverage {line_pct:.1f}% below {LINE_TARGET:.0f}%")
    if branch_pct < BRANCH_TARGET:
        fail(errors, f"branch coverage {branch_pct:.1f}% below {BRANCH_TARGET:.0f}%")

    # COVER POINTS
    print("cover points:")
    if not cover:
        fail(errors, "no cover points in the coverage data")
    for name in sorted(cover):
        waiver = cover_waivers.get(name)
        if waiver:
            waiver["points"] += 1
            print(f"  {cover[name]:10} {name} (excluded: {waiver['reason']})")
            if cover[name] != 0:
                fail(errors, f"excluded cover point {name} was hit, so its exclusion is wrong")
            continue
        print(f"  {cover[name]:10} {name}")
        if cover[name] == 0:
            fail(errors, f"cover point {name} not hit")
    for waiver in cover_waivers.values():
        if waiver["points"] == 0:
            fail(errors, f"{args.waivers}:{waiver['line']}: no cover point {waiver['text']}")

    print(("FAIL" if errors else "PASS") + f" coverage: {len(errors)} errors, {len(files)} tests")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
