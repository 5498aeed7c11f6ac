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
TOGGLE_EXCLUSIONS = os.path.join(ROOT, "dv", "cov", "toggle_exclusions.txt")
PLAN = os.path.join(ROOT, "doc", "test_plan.rst")
TARGET = 90.0
ARM_KINDS = {"if", "else", "elsif", "case"}
# modules whose logic is mostly continuous assignments, which carry no line or branch points
TOGGLE_MODULES = ("jv_top", "jv_vrf", "jv_ram_1r1w", "jv_fma_unpack", "jv_vmem")
# widest signal of those modules is the 2,048-bit register-file read bus
TOGGLE_MAX_WIDTH = 4096


def file_list(path):
    files = []
    for line in open(path):
        entry = line.strip()
        if entry.endswith((".v", ".sv")):
            files.append(entry)
    return files


def toggle_control():
    # coverage_off removes line points as well as toggles, so the toggle model is a build of its own
    kept = {f"rtl/{module}.v" for module in TOGGLE_MODULES}
    sources = file_list("dv/sim.f") + file_list("rtl/jv.f") + sorted(glob.glob("dv/checkers/*.sv"))
    missing = kept - set(sources)
    if missing:
        return None, f"not in the file lists: {', '.join(sorted(missing))}"
    path = os.path.join(BUILD, "toggle.vlt")
    with open(path, "w") as out:
        out.write("`verilator_config\n")
        for source in sources:
            if source not in kept:
                out.write(f'coverage_off -file "*{source}"\n')
    return path, None


def build(kind, jobs):
    model = [f for f in sorted(glob.glob("dv/model/*.cpp")) if not f.endswith("_test.cpp")]
    includes = " ".join("-I" + os.path.join(ROOT, d) for d in ("dv/model", "dv/tb", "sw"))
    if kind == "line":
        options = ["--coverage-line", "--coverage-user"]
    else:
        control, problem = toggle_control()
        if problem:
            print(f"FAIL toggle build: {problem}")
            return False
        options = ["--coverage-toggle", "--coverage-max-width", str(TOGGLE_MAX_WIDTH), control]
    command = ["verilator", "--cc", "--exe", "--build", "-j", str(jobs), "--assert",
               "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style"]
    command += options + ["--top-module", "jv_top", "--prefix", "Vjv_top", "-Mdir", model_dir(kind), "-o", "Vjv_tb",
                          "-f", "dv/sim.f", "-f", "rtl/jv.f"]
    command += sorted(glob.glob("dv/checkers/*.sv")) + sorted(glob.glob("dv/tb/*.cpp")) + model
    command += ["-CFLAGS", "-std=c++17 -O1 " + includes]
    with open(os.path.join(BUILD, f"build_{kind}.log"), "w") as log:
        return subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode == 0


def model_dir(kind):
    return os.path.join(BUILD, "obj" if kind == "line" else "obj_toggle")


def merged_name(kind):
    return "merged.dat" if kind == "line" else "merged_toggle.dat"


def run_dir(kind):
    return os.path.join(BUILD, "runs" if kind == "line" else "runs_toggle")


def read_tests():
    tests = []
    for line in open(TESTS):
        fields = line.split()
        if fields and not fields[0].startswith("#") and len(fields) >= 2:
            tests.append((fields[0], fields[1]))
    return tests


def run_test(kind, name, seed):
    stem = os.path.join(run_dir(kind), f"{name}.{seed}")
    for suffix in (".dat", ".log", ".rc", ".verdict"):
        if os.path.exists(stem + suffix):
            os.remove(stem + suffix)
    command = ["timeout", "900", os.path.join(model_dir(kind), "Vjv_tb"), f"+test={name}", f"+seed={seed}",
               "+verilator+rand+reset+2", f"+verilator+seed+{seed}", f"+jv_cov_file={stem}.dat"]
    if kind == "toggle":
        command.append("+jv_cov_from_reset")
    with open(stem + ".log", "w") as log:
        status = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT).returncode
    with open(stem + ".rc", "w") as rc:
        rc.write(f"{status}\n")
    # the test runner's own verdict, so a listed run counts only when it failed exactly as listed
    subprocess.run(["bash", "-c", 'source dv/results.sh && verdict "$@"', "verdict", run_dir(kind), KNOWN, name, seed],
                   cwd=ROOT)
    if not os.path.exists(stem + ".verdict"):
        return f"FAIL  {name}/{seed}: no verdict", stem + ".dat"
    return open(stem + ".verdict").read().strip(), stem + ".dat"


def parse_dat(path, problems):
    points = collections.defaultdict(int)
    user = {}
    toggles = collections.defaultdict(lambda: [0, 0])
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
        elif kind == "toggle" and source.startswith("rtl/"):
            signal = re.match(r"(\w+)(?:\[(\d+)\])?:([01])->[01]$", keys.get("o", ""))
            if not signal:
                problems.append(f"{os.path.basename(path)} line {number}: toggle point not understood")
                continue
            module = keys.get("page", "").split("/", 1)[-1]
            bit = int(signal.group(2)) if signal.group(2) else None
            toggles[(module, keys.get("h", ""), signal.group(1), bit)][int(signal.group(3))] += count
    return points, user, toggles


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


def base_module(module):
    # a parameterized module carries Verilator's suffix of its parameter values
    return re.sub(r"__.*$", "", module)


def read_toggle_exclusions(toggles):
    problems = []
    rules = []
    for number, raw in enumerate(open(TOGGLE_EXCLUSIONS), 1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        match = re.match(r"(\w+)\s+(\w+)(?:\[([\d:,]+)\])?\s+(\S.*)$", text)
        bits = set()
        for item in (match.group(3).split(",") if match and match.group(3) else []):
            bounds = item.split(":")
            if len(bounds) > 2 or not all(bound.isdigit() for bound in bounds):
                match = None
                break
            low, high = min(map(int, bounds)), max(map(int, bounds))
            bits.update(range(low, high + 1))
        if not match:
            problems.append(f"toggle exclusions line {number} not understood: {text}")
            continue
        rules.append((number, match.group(1), match.group(2), bits or None))
    matched = collections.defaultdict(set)
    excluded = set()
    for key in toggles:
        module, _, signal, bit = key
        for number, rule_module, rule_signal, bits in rules:
            if rule_module in (module, base_module(module)) and signal == rule_signal and (bits is None or bit in bits):
                matched[number].add(bit)
                excluded.add(key)
    for number, module, signal, bits in rules:
        if not matched[number] or (bits and matched[number] != bits):
            problems.append(f"toggle exclusions line {number}: {module} has no toggle point for some bits of {signal}")
    return excluded, problems


def bit_ranges(bits):
    ranges = []
    for bit in sorted(bits):
        if ranges and bit == ranges[-1][1] + 1:
            ranges[-1][1] = bit
        else:
            ranges.append([bit, bit])
    return ",".join(str(low) if low == high else f"{high}:{low}" for low, high in reversed(ranges))


def report_toggles(toggles, failures):
    excluded, problems = read_toggle_exclusions(toggles)
    failures += problems
    # a bit of one instance is toggled when it rose and fell in the merged runs
    per_module = collections.defaultdict(lambda: [0, 0, set()])
    untoggled = collections.defaultdict(set)
    for key, (rose, fell) in sorted(toggles.items(), key=lambda item: str(item[0])):
        module, instance, signal, bit = key
        module = base_module(module)
        if key in excluded:
            if rose or fell:
                failures.append(f"excluded toggle {module} {signal}[{bit}] of {instance} changed "
                                f"({rose} rises, {fell} falls)")
            continue
        row = per_module[module]
        row[1] += 1
        row[2].add(instance)
        if rose and fell:
            row[0] += 1
        else:
            state = "never changed" if not (rose or fell) else "only rose" if rose else "only fell"
            untoggled[(module, instance, signal, state)].add(-1 if bit is None else bit)
    print(f"{'toggle module':34} {'instances':>9} {'bits toggled':>19}")
    total = [0, 0]
    for module in TOGGLE_MODULES:
        toggled, bits, instances = per_module.get(module, [0, 0, set()])
        if bits == 0:
            failures.append(f"toggle coverage of {module} could not be measured: no toggle points")
        print(f"{module:34} {len(instances):9} {toggled:8}/{bits:<8} {shown(percent(toggled, bits))}")
        total = [total[0] + toggled, total[1] + bits]
    for module in sorted(set(per_module) - set(TOGGLE_MODULES)):
        failures.append(f"toggle points in {module}, which is not a toggle-coverage module")
    figure = percent(total[0], total[1]) if total[1] else 0.0
    print(f"{'total':34} {'':9} {total[0]:8}/{total[1]:<8} {shown(figure)}")
    print(f"excluded toggle bits: {len(excluded)}")
    lines = []
    for (module, instance, signal, state), bits in sorted(untoggled.items()):
        name = signal if bits == {-1} else f"{signal}[{bit_ranges(bits)}]"
        lines.append(f"{module} {name} {state} in {instance}")
    with open(os.path.join(BUILD, "untoggled.txt"), "w") as out:
        out.write("\n".join(lines) + "\n")
    print(f"{len(lines)} signals with bits neither toggled nor excluded, listed in {BUILD}/untoggled.txt")
    for line in lines[:40]:
        print("  " + line)
    if len(lines) > 40:
        print(f"  ... {len(lines) - 40} more")
    return figure


def read_plan():
    text = open(PLAN).read()
    plan = {}
    for row in re.finditer(r"\* - ((?:``cp_\w+``(?:, )?)+)\s*\n\s*- (\d+)", text):
        for name in re.findall(r"``(cp_\w+)``", row.group(1)):
            plan[name] = int(row.group(2))
    return plan


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def shown(figure):
    # truncated, so a figure with a miss never prints as 100.0
    return f"{int(figure * 10 + 1e-9) / 10:5.1f}%"


def main():
    parser = argparse.ArgumentParser(description="coverage of the top-level test list")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--report-only", action="store_true",
                        help="skip the build and the runs and report the last merged data; test results are not checked")
    args = parser.parse_args()
    os.chdir(ROOT)
    os.makedirs(run_dir("line"), exist_ok=True)
    os.makedirs(run_dir("toggle"), exist_ok=True)
    failures = []

    tests = read_tests()
    kinds = ("line", "toggle")
    if not args.report_only:
        # the line and toggle models are built side by side and every test runs on both
        split = {"line": max(1, args.jobs - args.jobs // 2), "toggle": max(1, args.jobs // 2)}
        with concurrent.futures.ThreadPoolExecutor(2) as pool:
            built = dict(zip(kinds, pool.map(lambda kind: build(kind, split[kind]), kinds)))
        for kind in kinds:
            if not built[kind]:
                print(f"FAIL {kind} coverage build, see {BUILD}/build_{kind}.log")
        if not all(built.values()):
            return 1
        runs = [(kind, name, seed) for kind in kinds for name, seed in tests]
        with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
            results = list(pool.map(lambda run: run_test(*run), runs))
        dats = collections.defaultdict(list)
        expected = 0
        for (kind, name, seed), (verdict, dat) in zip(runs, results):
            expected += verdict.startswith("XFAIL ")
            if not verdict.startswith(("PASS ", "XFAIL ")):
                detail = verdict.split(": ", 1)[-1]
                failures.append(f"{name}/{seed} on the {kind} model: {detail}, see {dat[:-4]}.log")
            elif not os.path.exists(dat):
                failures.append(f"{name}/{seed} on the {kind} model wrote no coverage data")
            else:
                dats[kind].append(dat)
        print(f"{len(tests)} tests run on each model, {len(dats['line'])} and {len(dats['toggle'])} merged, "
              f"{expected} expected failures in all")
        for kind in kinds:
            merged = os.path.join(BUILD, merged_name(kind))
            if subprocess.run(["verilator_coverage", "-write", merged] + dats[kind]).returncode != 0:
                print(f"FAIL verilator_coverage could not merge the {kind} data")
                return 1
        subprocess.run(["verilator_coverage", "--annotate", os.path.join(BUILD, "annotate"), "--annotate-min", "1",
                        os.path.join(BUILD, merged_name("line"))], stdout=subprocess.DEVNULL)
    for kind in kinds:
        if not os.path.exists(os.path.join(BUILD, merged_name(kind))):
            print(f"FAIL no merged {kind} coverage data")
            return 1
    points, user, _ = parse_dat(os.path.join(BUILD, merged_name("line")), failures)
    _, _, toggles = parse_dat(os.path.join(BUILD, merged_name("toggle")), failures)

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
        print(f"{source:34} {row[0]:5}/{row[1]:<5} {shown(percent(row[0], row[1]))} {row[2]:5}/{row[3]:<5}"
              f" {shown(percent(row[2], row[3]))}")
        total = [a + b for a, b in zip(total, row)]
    line_figure = percent(total[0], total[1])
    branch_figure = percent(total[2], total[3])
    print(f"{'total':34} {total[0]:5}/{total[1]:<5} {shown(line_figure)} {total[2]:5}/{total[3]:<5}"
          f" {shown(branch_figure)}")
    print(f"excluded points: {excluded}")
    with open(os.path.join(BUILD, "missed.txt"), "w") as out:
        out.write("\n".join(missed) + "\n")
    print(f"{len(missed)} points not reached, listed in {BUILD}/missed.txt")
    if line_figure < TARGET:
        failures.append(f"line coverage {line_figure:.1f}% is below {TARGET:.0f}%")
    if branch_figure < TARGET:
        failures.append(f"branch coverage {branch_figure:.1f}% is below {TARGET:.0f}%")

    # toggles of the assign-only modules, reported without a target
    toggle_figure = report_toggles(toggles, failures)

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
    print(f"coverage {verdict}: lines {shown(line_figure).strip()}, branches {shown(branch_figure).strip()}, "
          f"toggles {shown(toggle_figure).strip()}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
