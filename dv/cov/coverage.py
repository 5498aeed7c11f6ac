#!/usr/bin/env python3
import argparse
import collections
import concurrent.futures
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
BUILD = os.path.join(ROOT, "build", "cov")
TESTS = os.path.join(ROOT, "dv", "tb", "tests.txt")
KNOWN = os.path.join(ROOT, "dv", "tb", "known_failures.txt")
EXCLUSIONS = os.path.join(ROOT, "dv", "cov", "exclusions.txt")
PLAN = os.path.join(ROOT, "doc", "test_plan.rst")
TARGET = 90.0
ARM_KINDS = {"if", "else", "elsif", "case"}


def build(jobs):
    model = [f for f in sorted(glob.glob("dv/model/*.cpp")) if not f.endswith("_test.cpp")]
    includes = " ".join("-I" + os.path.join(ROOT, d) for d in ("dv/model", "dv/tb", "sw"))
    command = ["verilator", "--cc", "--exe", "--build", "-j", str(jobs), "--assert",
               "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "--coverage-line", "--coverage-user", "--top-module", "jv_top", "--prefix", "Vjv_top",
               "-Mdir", os.path.join(BUILD, "obj"), "-o", "Vjv_tb", "-f", "dv/sim.f", "-f", "rtl/jv.f"]
    command += sorted(glob.glob("dv/checkers/*.sv")) + sorted(glob.glob("dv/tb/*.cpp")) + model
    command += ["-CFLAGS", "-std=c++17 -O1 " + includes]
    with open(os.path.join(BUILD, "build.log"), "w") as log:
        return subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode == 0


def read_tests():
    tests = []
    for line in open(TESTS):
        fields = line.split()
        if fields and not fields[0].startswith("#") and len(fields) >= 2:
            tests.append((fields[0], fields[1]))
    known = {}
    if os.path.exists(KNOWN):
        for line in open(KNOWN):
            fields = line.split(None, 1)
            if fields and not fields[0].startswith("#"):
                known[fields[0]] = fields[1].strip() if len(fields) > 1 else ""
    return tests, known


def run_test(name, seed):
    stem = os.path.join(BUILD, "runs", f"{name}.{seed}")
    for suffix in (".dat", ".log"):
        if os.path.exists(stem + suffix):
            os.remove(stem + suffix)
    command = ["timeout", "900", os.path.join(BUILD, "obj", "Vjv_tb"), f"+test={name}", f"+seed={seed}",
               "+verilator+rand+reset+2", f"+verilator+seed+{seed}", f"+jv_cov_file={stem}.dat"]
    with open(stem + ".log", "w") as log:
        status = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT).returncode
    text = open(stem + ".log", errors="replace").read()
    passed = status == 0 and re.search(rf"^RESULT {re.escape(name)} {re.escape(seed)} PASS", text, re.M)
    return bool(passed), status, stem + ".dat"


def parse_dat(path, problems):
    points = collections.defaultdict(int)
    user = {}
    for number, line in enumerate(open(path, errors="replace"), 1):
        match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
        if not match:
            if not line.startswith("#") and line.strip():
                problems.append(f"{os.path.basename(path)} line {number} not understood")
            continue
        keys = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
        count = int(match.group(2))
        kind = keys.get("t", "")
        source = keys.get("f", "")
        if kind == "user" and source.endswith("jv_cov_points.sv"):
            user[keys.get("h", "")] = (keys.get("o", ""), count)
        elif kind in ("line", "branch") and source.startswith("rtl/"):
            module = keys.get("page", "").split("/", 1)[-1]
            key = (source, int(keys.get("l", 0)), int(keys.get("n", 0)), kind, keys.get("o", ""), module,
                   keys.get("S", keys.get("l", "0")))
            points[key] += count
    return points, user


def span_lines(span):
    lines = []
    for item in span.split(","):
        first, _, last = item.partition("-")
        if first.isdigit():
            lines += range(int(first), int(last or first) + 1)
    return lines


def read_exclusions(points):
    problems = []
    lines = set()
    modules = set()
    for number, raw in enumerate(open(EXCLUSIONS), 1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        at_line = re.match(r"(rtl/\S+\.v):(\d+)\s+(\S.*)$", text)
        at_module = re.match(r"module\s+(\w+)\s+(\S.*)$", text)
        if at_line:
            key = (at_line.group(1), int(at_line.group(2)))
            if not any((p[0], p[1]) == key for p in points):
                problems.append(f"exclusions line {number}: no coverage point at {key[0]}:{key[1]}")
            lines.add(key)
        elif at_module:
            if not any(p[5] == at_module.group(1) for p in points):
                problems.append(f"exclusions line {number}: no coverage point in module {at_module.group(1)}")
            modules.add(at_module.group(1))
        else:
            problems.append(f"exclusions line {number} not understood: {text}")
    return lines, modules, problems


def read_plan():
    text = open(PLAN).read()
    plan = {}
    for row in re.finditer(r"\* - ((?:``cp_\w+``(?:, )?)+)\s*\n\s*- (\d+)", text):
        for name in re.findall(r"``(cp_\w+)``", row.group(1)):
            plan[name] = int(row.group(2))
    return plan


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description="coverage of the top-level test list")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--report-only", action="store_true",
                        help="skip the build and the runs and report the last merged data; test results are not checked")
    args = parser.parse_args()
    os.chdir(ROOT)
    os.makedirs(os.path.join(BUILD, "runs"), exist_ok=True)
    failures = []

    tests, known = read_tests()
    dats = []
    if not args.report_only:
        if not build(args.jobs):
            print(f"FAIL build, see {BUILD}/build.log")
            return 1
        with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
            results = list(pool.map(lambda t: run_test(*t), tests))
        expected = 0
        for (name, seed), (passed, status, dat) in zip(tests, results):
            reason = known.get(f"{name}/{seed}", known.get(name))
            expected += reason is not None and not passed
            if passed and reason is not None:
                failures.append(f"{name}/{seed} is a known failure but passed")
            elif not passed and reason is None:
                failures.append(f"{name}/{seed} failed (exit {status}), see {dat[:-4]}.log")
            elif not os.path.exists(dat):
                failures.append(f"{name}/{seed} wrote no coverage data")
            else:
                dats.append(dat)
        print(f"{len(tests)} tests run, {len(dats)} merged, {expected} of them expected failures")
        merged = os.path.join(BUILD, "merged.dat")
        if subprocess.run(["verilator_coverage", "-write", merged] + dats).returncode != 0:
            print("FAIL verilator_coverage could not merge the data")
            return 1
        subprocess.run(["verilator_coverage", "--annotate", os.path.join(BUILD, "annotate"), "--annotate-min", "1",
                        merged], stdout=subprocess.DEVNULL)
    merged = os.path.join(BUILD, "merged.dat")
    if not os.path.exists(merged):
        print("FAIL no merged coverage data")
        return 1
    points, user = parse_dat(merged, failures)

    # lines and branches over rtl/
    excluded_lines, excluded_modules, problems = read_exclusions(points)
    failures += problems
    # a source line is covered when every point attached to it was reached; every arm is a branch
    per_file = collections.defaultdict(lambda: [0, 0, 0, 0])
    source_lines = {}
    missed = []
    excluded = 0
    for (source, line, column, kind, comment, module, span), count in sorted(points.items()):
        if (source, line) in excluded_lines or module in excluded_modules:
            excluded += 1
            continue
        for attached in span_lines(span) or [line]:
            source_lines[(source, attached)] = source_lines.get((source, attached), True) and count > 0
        if kind == "branch" or comment in ARM_KINDS:
            per_file[source][3] += 1
            per_file[source][2] += count > 0
        if count == 0:
            missed.append(f"{source}:{line}:{column} {kind} {comment}")
    for (source, _), covered in source_lines.items():
        per_file[source][1] += 1
        per_file[source][0] += covered
    print(f"{'file':34} {'lines':>16} {'branches':>16}")
    total = [0, 0, 0, 0]
    for source, row in sorted(per_file.items()):
        print(f"{source:34} {row[0]:5}/{row[1]:<5} {percent(row[0], row[1]):5.1f}% {row[2]:5}/{row[3]:<5}"
              f" {percent(row[2], row[3]):5.1f}%")
        total = [a + b for a, b in zip(total, row)]
    line_figure = percent(total[0], total[1])
    branch_figure = percent(total[2], total[3])
    print(f"{'total':34} {total[0]:5}/{total[1]:<5} {line_figure:5.1f}% {total[2]:5}/{total[3]:<5}"
          f" {branch_figure:5.1f}%")
    print(f"excluded points: {excluded}")
    with open(os.path.join(BUILD, "missed.txt"), "w") as out:
        out.write("\n".join(missed) + "\n")
    print(f"{len(missed)} points not reached, listed in {BUILD}/missed.txt")
    if line_figure < TARGET:
        failures.append(f"line coverage {line_figure:.1f}% is below {TARGET:.0f}%")
    if branch_figure < TARGET:
        failures.append(f"branch coverage {branch_figure:.1f}% is below {TARGET:.0f}%")

    # cover points of the test plan
    plan = read_plan()
    if not plan:
        failures.append("the test plan lists no cover points")
    found = collections.defaultdict(list)
    for hier, (label, count) in sorted(user.items()):
        where = hier.split("u_cov_points.", 1)[-1]
        for mangled, plain in (("__BRA__", "["), ("__KET__", "]"), ("__DOT__", ".")):
            where = where.replace(mangled, plain)
        found[label].append((where, count))
    print(f"{'cover point':34} {'hit':>9} {'fewest':>8} {'total':>9}")
    for label in sorted(set(plan) | set(found)):
        instances = found.get(label, [])
        hit = sum(1 for _, count in instances if count > 0)
        fewest = min((count for _, count in instances), default=0)
        print(f"{label:34} {hit:4}/{len(instances):<4} {fewest:8} {sum(c for _, c in instances):9}")
        if label not in plan:
            failures.append(f"cover point {label} is not in the test plan")
        elif len(instances) != plan[label]:
            failures.append(f"cover point {label} has {len(instances)} instances, the test plan lists {plan[label]}")
        for where, count in instances:
            if count == 0:
                failures.append(f"cover point {where} was not hit")

    for failure in failures:
        print("FAIL " + failure)
    verdict = "FAIL" if failures else "REPORT (tests not run)" if args.report_only else "PASS"
    print(f"coverage {verdict}: lines {line_figure:.1f}%, branches {branch_figure:.1f}%")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
