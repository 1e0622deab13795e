#!/usr/bin/env python3
"""Line and branch coverage of the RTL"""

import argparse
import fnmatch
import hashlib
import json
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "top"))
sys.path.insert(0, os.path.join(ROOT, "dv"))

import run_top  # noqa: E402
import unit_vectors  # noqa: E402

COVER_FLAGS = ["--coverage-line", "--coverage-user"]
COVER_FILES = ["dv/coverage/pv_cover_top.sv"]
PLAIN_LIST = os.path.join(ROOT, "dv", "coverage", "plain_cases.txt")
GOAL = 90.0

# Sources whose change can move the coverage of a run. The plain-build check takes a data file
# of an earlier run only when it was written from exactly these sources and flags.
STAMP_SOURCES = ["rtl", "dv/top", "dv/unit", "dv/common", "dv/tests/cases", "dv/model/pv_*.py",
                 "dv/coverage/pv_cover_top.sv"]
STAMP_SKIP = (".rst", ".md")


def log(message):
    print(f"coverage: {message}", flush=True)


def measured(cmd, out, cwd=ROOT):
    """Run a command and return its exit status and the processor time of its whole tree"""
    process = subprocess.Popen(cmd, cwd=cwd, stdout=out, stderr=subprocess.STDOUT)
    _, status, usage = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, usage.ru_utime + usage.ru_stime


def source_stamp(sim_flags):
    """Hash of the sources and flags that a coverage run depends on"""
    # Leave the job count and the compiler options out, since neither moves a point
    options = ("-j", "-MAKEFLAGS", "-CFLAGS")
    kept = [flag for i, flag in enumerate(sim_flags)
            if flag not in options and (i == 0 or sim_flags[i - 1] not in options)]
    digest = hashlib.sha256(" ".join(kept + COVER_FLAGS).encode())
    return unit_vectors.hash_sources(digest, STAMP_SOURCES, STAMP_SKIP)


def stamp_data(data, stamp):
    with open(data + ".stamp", "w") as f:
        f.write(stamp + "\n")


def current_data(data, stamp):
    """The data file when it was written from the present sources, else None"""
    path = data + ".stamp"
    if os.path.exists(data) and os.path.exists(path) and open(path).read().strip() == stamp:
        return data
    return None


def build(sim_flags, mdir, file_lists, top, extra_files, build_log, cover=True, stamp=None):
    cmd = ["verilator"] + sim_flags + [mdir] + (COVER_FLAGS if cover else [])
    for path in file_lists:
        cmd += ["-f", path]
    cmd += extra_files + ["--top-module", top, "-o", "sim"]

    # Keep a build made from the present sources with the same command and Verilator
    flags = [flag for i, flag in enumerate(cmd) if flag != "-j" and (i == 0 or cmd[i - 1] != "-j")]
    version = subprocess.run(["verilator", "--version"], capture_output=True, text=True).stdout
    key = hashlib.sha256(" ".join([stamp or "", version] + flags).encode()).hexdigest()[:32]
    key_path = os.path.join(mdir, "build.stamp")
    if (stamp and os.path.exists(os.path.join(mdir, "sim")) and os.path.exists(key_path)
            and open(key_path).read().strip() == key):
        log(f"{top}: kept the build in {mdir}, made from the present sources")
        return True, 0.0
    if os.path.exists(key_path):
        os.remove(key_path)
    with open(build_log, "w") as out:
        status, seconds = measured(cmd, out)
    if status != 0:
        with open(build_log) as out:
            print("".join(out.readlines()[-20:]), end="")
    elif stamp:
        with open(key_path, "w") as f:
            f.write(key + "\n")
    return status == 0, seconds


def run_unit(name, args):
    work = os.path.join(args.build, "unit", name)
    os.makedirs(work, exist_ok=True)
    data = os.path.join(work, "coverage.dat")
    if os.path.exists(data):
        os.remove(data)

    # Generate vectors, or take those the mutant runner made from the same sources
    start = time.time()
    processor = 0.0
    gen = os.path.join(ROOT, "dv", "unit", name, "gen.sh")
    if os.access(gen, os.X_OK):
        passed, processor, reused = unit_vectors.vectors(gen, name, work, args.vectors,
                                                         args.vector_stamp,
                                                         os.path.join(work, "gen.log"))
        if not passed:
            return name, False, None, "gen.sh failed", processor
        if reused:
            log(f"unit {name}: vectors taken from {args.vectors}")

    # Build and run as the unit target does
    log(f"unit {name}: building")
    built, seconds = build(args.sim_flags, os.path.join(work, "obj"), [f"dv/unit/{name}/files.f"],
                           f"tb_{name}", [], os.path.join(work, "build.log"), stamp=args.stamp)
    processor += seconds
    if not built:
        return name, False, None, "build failed", processor
    log(f"unit {name}: running")
    sim = [os.path.join(work, "obj", "sim"), "+verilator+seed+1", "+verilator+rand+reset+2",
           f"+builddir={work}", f"+srcdir={ROOT}", f"+verilator+coverage+file+{data}"]
    with open(os.path.join(work, "run.log"), "w") as out:
        processor += measured(sim, out, cwd=work)[1]
    with open(os.path.join(work, "run.log")) as out:
        text = out.read()
    passed = any(line.startswith("TEST PASSED") for line in text.splitlines())
    reason = "" if passed else next((line for line in text.splitlines()
                                     if line.startswith("TEST FAILED")), "no result line")
    log(f"unit {name}: {'passed' if passed else 'FAILED ' + reason} in {time.time() - start:.0f} s, "
        f"processor {processor:.0f} s")
    if os.path.exists(data):
        stamp_data(data, args.stamp)
    return name, passed, data if os.path.exists(data) else None, reason, processor


def timed(function, name, args):
    start = time.time()
    return function(name, args), time.time() - start


def run_top_case(name, args, simdir, cover=True):
    top = os.path.join(args.build, "top")
    data = os.path.join(top, f"{name}.dat")
    if os.path.exists(data):
        os.remove(data)
    build_name = "coverage" if cover else "plain"
    log(f"top {name}: running in the {build_name} build")
    start = time.time()
    cmd = [sys.executable, os.path.join(ROOT, "dv", "top", "run_top.py"), "--build", top,
           "--simdir", simdir, "--only", name]
    if cover:
        cmd += ["--sim-args", f"+verilator+coverage+file+{data}"]
    if args.model_cache:
        cmd += ["--model-cache", args.model_cache]
    with open(os.path.join(top, f"{name}.log"), "w") as out:
        status, processor = measured(cmd, out)
    with open(os.path.join(top, f"{name}.log")) as out:
        lines = out.read().splitlines()
    known = next((line for line in lines if line.startswith("KNOWN FAIL")), "")
    passed = status == 0 and (known or any(line.startswith("PASS ") for line in lines))
    reason = "" if passed else next((line for line in lines if "FAIL" in line), "no result line")
    state = "passed" if passed and not known else known if passed else "FAILED " + reason
    log(f"top {name}: {state} in {time.time() - start:.0f} s, processor {processor:.0f} s")
    if os.path.exists(data):
        stamp_data(data, args.stamp)
    return "top/" + name, passed, data if os.path.exists(data) else None, reason, processor


def unit_order(units, path):
    """Units by the time each took when last run, the longest first

    A unit without a recorded time is placed by the size of the sources it builds, because the
    build dominates most unit runs.
    """
    recorded = json.load(open(path)) if os.path.exists(path) else {}

    def source_bytes(name):
        total = 0
        for line in open(os.path.join(ROOT, "dv", "unit", name, "files.f")):
            entry = os.path.join(ROOT, line.strip())
            if line.strip() and os.path.isfile(entry):
                total += os.path.getsize(entry)
        return total

    known = [name for name in units if name in recorded]
    scale = (sum(recorded[name] for name in known)
             / max(1, sum(source_bytes(name) for name in known))) if known else 1.0
    return sorted(units, key=lambda name: -recorded.get(name, scale * source_bytes(name)))


def read_exclusions(path):
    rules = []
    for number, line in enumerate(open(path), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in line.rstrip("\n").split(" | ")]
        if len(fields) != 4 or fields[1] not in ("block", "line", "branch") or not fields[3]:
            raise SystemExit(f"coverage: {path}:{number}: expected 'files | kind | pattern | reason'")
        rules.append({"files": fields[0], "kind": fields[1], "pattern": fields[2],
                      "reason": fields[3], "used": 0})
    return rules


def directive_blocks(lines, directive):
    """Line numbers from each matching `ifdef or `ifndef to its own `endif."""
    found = set()
    opener = re.compile(r"^\s*" + re.escape(directive) + r"\b")
    depth_stack = []
    for number, text in enumerate(lines, 1):
        stripped = text.strip()
        if re.match(r"`if(n)?def\b", stripped):
            inside = bool(depth_stack) and depth_stack[-1]
            depth_stack.append(inside or bool(opener.match(text)))
        if depth_stack and depth_stack[-1]:
            found.add(number)
        if stripped.startswith("`endif") and depth_stack:
            depth_stack.pop()
    return found


def excluded_lines(path, rules):
    """Per line of one file, the rule that excludes it and whether only branches go."""
    lines = open(os.path.join(ROOT, path)).read().splitlines()
    result = {}
    for rule in rules:
        if not fnmatch.fnmatch(path, rule["files"]):
            continue
        if rule["kind"] == "block":
            numbers = directive_blocks(lines, rule["pattern"])
        else:
            pattern = re.compile(rule["pattern"])
            numbers = {n for n, text in enumerate(lines, 1) if pattern.search(text)}
        for number in numbers:
            result.setdefault(number, rule)
    return result


DECISIONS = ("if", "else", "elsif", "case", "cond_then", "cond_else")


def read_points(path):
    """Coverage points of a data file written by verilator_coverage, as field maps."""
    for text in open(path, encoding="latin-1"):
        if not text.startswith("C '"):
            continue
        key, _, count = text.rstrip().rpartition(" ")
        fields = dict(item.split("\x02", 1) for item in key[3:-1].split("\x01") if "\x02" in item)
        yield fields, int(count)


def parse_coverage(info, merged, files):
    # Take line counts from the lcov export
    line_hits = {}
    current = None
    for text in open(info):
        text = text.strip()
        if text.startswith("SF:"):
            name = os.path.relpath(os.path.join(ROOT, text[3:]), ROOT)
            current = name if name in files else None
        elif current is not None and text.startswith("DA:"):
            number, count = text[3:].split(",")[:2]
            key = (current, int(number))
            line_hits[key] = line_hits.get(key, 0) + int(count)

    # Take decision outcomes from the merged points, summed over instances
    branch_hits = {}
    for fields, count in read_points(merged):
        path = os.path.relpath(os.path.join(ROOT, fields.get("f", "")), ROOT)
        if path not in files or fields.get("o") not in DECISIONS:
            continue
        key = (path, int(fields["l"]), fields.get("n", ""), fields["o"])
        branch_hits[key] = branch_hits.get(key, 0) + count
    return line_hits, branch_hits


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(args, files, rules, prefix="merged"):
    line_hits, branch_hits = parse_coverage(os.path.join(args.build, f"{prefix}.info"),
                                            os.path.join(args.build, f"{prefix}.dat"), set(files))
    for rule in rules:
        rule["used"] = 0
    exclusions = {path: excluded_lines(path, rules) for path in files}
    rows = []
    totals = [0, 0, 0, 0]
    missed = []
    for path in files:
        counts = [0, 0, 0, 0]
        for (name, number), count in sorted(line_hits.items()):
            if name != path:
                continue
            rule = exclusions[path].get(number)
            if rule and rule["kind"] != "branch":
                rule["used"] += 1
                continue
            counts[1] += 1
            counts[0] += count > 0
            if count == 0:
                missed.append(f"{path}:{number} line")
        for (name, number, column, branch), count in sorted(branch_hits.items()):
            if name != path:
                continue
            rule = exclusions[path].get(number)
            if rule:
                rule["used"] += 1
                continue
            counts[3] += 1
            counts[2] += count > 0
            if count == 0:
                missed.append(f"{path}:{number} branch {branch}")
        if counts[1] == 0 and counts[3] == 0:
            continue
        rows.append((path, counts))
        totals = [a + b for a, b in zip(totals, counts)]

    # Print the table
    out = []
    out.append(f"{'file':28s} {'lines':>13s} {'line %':>7s} {'branches':>13s} {'branch %':>8s}")
    for path, (lh, lt, bh, bt) in rows:
        flag = " *" if percent(lh, lt) < GOAL or percent(bh, bt) < GOAL else ""
        out.append(f"{os.path.basename(path):28s} {lh:6d}/{lt:<6d} {percent(lh, lt):7.1f} "
                   f"{bh:6d}/{bt:<6d} {percent(bh, bt):8.1f}{flag}")
    lh, lt, bh, bt = totals
    out.append(f"{'total':28s} {lh:6d}/{lt:<6d} {percent(lh, lt):7.1f} "
               f"{bh:6d}/{bt:<6d} {percent(bh, bt):8.1f}")
    out.append("(* below the goal of 90%)")
    for rule in rules:
        out.append(f"exclusion {rule['files']} {rule['kind']} {rule['pattern']}: "
                   f"{rule['used']} points")
        if not rule["used"]:
            out.append("  this exclusion matches nothing and can be removed")
    text = "\n".join(out)
    print(text)
    with open(os.path.join(args.build, f"{prefix}_summary.txt"), "w") as f:
        f.write(text + "\n")
    with open(os.path.join(args.build, f"{prefix}_missed.txt"), "w") as f:
        f.write("\n".join(missed) + "\n")
    return totals


def report_cover_points(args):
    """User cover points from the merged data, by name and hit count."""
    merged = os.path.join(args.build, "merged.dat")
    points = {}
    for fields, count in read_points(merged):
        if fields.get("t") != "user":
            continue
        name = fields.get("h", "").rpartition("u_cover.")[2] or fields.get("o", "")
        points[name] = points.get(name, 0) + count
    hit = sum(1 for count in points.values() if count)
    with open(os.path.join(args.build, "cover_points.txt"), "w") as f:
        for name, count in sorted(points.items()):
            f.write(f"{count:10d} {name}\n")
    log(f"cover points: {hit} of {len(points)} hit (list in {args.build}/cover_points.txt)")
    for name, count in sorted(points.items()):
        if not count:
            log(f"cover point never hit: {name}")
    return hit, len(points)


def read_plain_cases():
    """Top-level cases that run in the plain build, from the list beside this script"""
    names = []
    for line in open(PLAIN_LIST):
        name = line.split("#")[0].strip()
        if name:
            names.append(name)
    return names


def reached(data, files, rules):
    """Line, branch and cover points of the RTL that a merged data file reaches"""
    exclusions = {path: excluded_lines(path, rules) for path in files}
    points = set()
    for fields, count in read_points(data):
        if not count:
            continue
        if fields.get("t") == "user":
            points.add(("cover", fields.get("h", "").rpartition("u_cover.")[2] or fields.get("o", "")))
            continue
        path = os.path.relpath(os.path.join(ROOT, fields.get("f", "")), ROOT)
        if path not in exclusions:
            continue
        rule = exclusions[path].get(int(fields["l"]))
        if rule and (rule["kind"] != "branch" or fields.get("o") in DECISIONS):
            continue
        points.add((path, int(fields["l"]), fields.get("n", ""), fields.get("o", "")))
    return points


def check_plain_cases(args, files, rules, results, plain):
    """Fail when a case listed for the plain build reaches a point that no other run reaches"""
    rest = [entry[2] for entry in results if entry[2] and entry[0] not in {"top/" + name for name in plain}]
    merged = os.path.join(args.build, "rest.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + rest, check=True,
                   stdout=subprocess.DEVNULL)
    only = sorted(reached(os.path.join(args.build, "merged.dat"), files, rules)
                  - reached(merged, files, rules))
    with open(os.path.join(args.build, "plain_only.txt"), "w") as f:
        for point in only:
            f.write(" ".join(str(field) for field in point) + "\n")
    if only:
        log(f"{len(only)} points are reached only by the cases of {PLAIN_LIST} "
            f"(list in {args.build}/plain_only.txt), first {only[0]}")
        return False
    log(f"every point the {len(plain)} cases of {os.path.basename(PLAIN_LIST)} reach is reached "
        "by the other runs too")
    return True


def run_tests(args, units, cover_names, plain_names, top_flags, plain_flags):
    """Build what the selected runs need and run them, the longest first

    Returns the result of every run as (name, passed, data, reason, processor) and the
    processor time of every build.
    """
    results = []
    processor = {}
    unit_times = os.path.join(args.build, "unit_durations.json")
    units = unit_order(units, unit_times)
    simdir = os.path.join(args.build, "top", "obj")
    plain_simdir = os.path.join(args.build, "plain", "obj")
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # Build the top-level testbench first, with and without coverage as needed
        builds = {}
        if cover_names:
            log("top: building with the cover points")
            builds[pool.submit(build, top_flags, simdir, ["dv/top/files.f"], "tb_top", COVER_FILES,
                               os.path.join(args.build, "top", "build.log"), True,
                               args.stamp)] = ("top", simdir, True)
        if plain_names:
            log(f"top: building without coverage for the {len(plain_names)} cases of "
                f"{os.path.basename(PLAIN_LIST)}")
            builds[pool.submit(build, plain_flags, plain_simdir, ["dv/top/files.f"], "tb_top", [],
                               os.path.join(args.build, "plain", "build.log"), False,
                               args.stamp)] = ("plain", plain_simdir, False)
        unit_jobs = [pool.submit(timed, run_unit, name, args) for name in units]
        cases = [run_top.case_name(case) for case in run_top.longest_first(
            [case for case in run_top.CASES
             if run_top.case_name(case) in set(cover_names) | set(plain_names)],
            os.path.join(args.build, "top", "durations.json"))]

        # Start the cases of each build as soon as it is ready
        top_jobs = []
        for job in as_completed(builds):
            label, directory, cover = builds[job]
            built, seconds = job.result()
            processor[f"build {label}"] = seconds
            if not built:
                log(f"{label}: build failed")
                results.append((f"{label} build", False, None, "build failed", seconds))
                continue
            log(f"{label}: built, processor {seconds:.0f} s")
            selected = [name for name in cases if (name in cover_names) == cover]
            top_jobs += [pool.submit(run_top_case, name, args, directory, cover)
                         for name in selected]
        results += [job.result() for job in top_jobs]
        unit_results = [job.result() for job in unit_jobs]
        results = [result for result, _ in unit_results] + results
        recorded = json.load(open(unit_times)) if os.path.exists(unit_times) else {}
        recorded.update({result[0]: round(seconds, 1) for result, seconds in unit_results})
        with open(unit_times, "w") as f:
            json.dump(recorded, f, indent=1, sort_keys=True)
    return results, processor


def write_processor(args, processor, results):
    """Keep the processor time of every build and run"""
    processor = dict(processor)
    processor.update({entry[0]: entry[4] for entry in results})
    with open(os.path.join(args.build, "processor.tsv"), "w") as f:
        for name, seconds in sorted(processor.items(), key=lambda item: -item[1]):
            f.write(f"{name}\t{seconds:.0f}\n")
    log(f"processor time of the builds and runs: {sum(processor.values()):.0f} s "
        f"(each in {args.build}/processor.tsv)")


def data_path(args, name):
    """Data file of a unit (its folder name) or of a top-level case (top/NAME)"""
    if name.startswith("top/"):
        return os.path.join(args.build, "top", name[4:] + ".dat")
    return os.path.join(args.build, "unit", name, "coverage.dat")


def check_candidates(args, files, rules, candidates, reference, top_flags, plain):
    """Check that the candidates reach no point that the other runs miss

    A candidate or reference run whose data was written from the present sources is taken
    as it is, and the others are run now. Every other run with such data joins the reference,
    except the cases of the plain-build list, because CI measures nothing in them. Checking
    against a part of the other runs is sound, since a point that a part reaches, all reach.
    """
    all_units = sorted(os.listdir(os.path.join(ROOT, "dv", "unit")))
    all_cases = [run_top.case_name(case) for case in run_top.CASES]
    unknown = sorted(set(candidates) - set(all_cases)) + sorted(
        set(reference) - set(all_cases) - set(all_units))
    if unknown:
        log(f"FAILED: unknown names: {', '.join(unknown)}")
        return 1
    log(f"data counts as present when its stamp is {args.stamp}")
    wanted = ["top/" + name for name in candidates] + [
        name if name in all_units else "top/" + name for name in reference]
    missing = [name for name in wanted if not current_data(data_path(args, name), args.stamp)]
    reused = [name for name in wanted if name not in missing]
    if reused:
        log(f"taking the data of {len(reused)} runs from the present sources: {', '.join(reused)}")
    results, processor = [], {}
    if missing:
        log(f"running {len(missing)} runs with coverage: {', '.join(missing)}")
        results, processor = run_tests(
            args, [name for name in missing if not name.startswith("top/")],
            [name[4:] for name in missing if name.startswith("top/")], [], top_flags, None)
        write_processor(args, processor, results)
    failed = [entry for entry in results if not entry[1]]
    for name, _, _, reason, _ in failed:
        log(f"run failed: {name}: {reason}")

    # Gather the candidates and every other run with data from the present sources
    candidate_data = [current_data(data_path(args, "top/" + name), args.stamp) for name in candidates]
    others = [name for name in all_units if name not in candidates] + [
        "top/" + name for name in all_cases if name not in candidates and name not in plain]
    other_data = [path for path in (current_data(data_path(args, name), args.stamp)
                                    for name in others) if path]
    if None in candidate_data or not other_data:
        log("FAILED: a candidate or the reference has no coverage data")
        return 1
    log(f"checking {len(candidates)} candidates against {len(other_data)} of the "
        f"{len(others)} other runs")
    for prefix, sources in (("candidates", candidate_data), ("reference", other_data)):
        subprocess.run(["verilator_coverage", "--write", os.path.join(args.build, f"{prefix}.dat")]
                       + sources, check=True, stdout=subprocess.DEVNULL)
    only = sorted(reached(os.path.join(args.build, "candidates.dat"), files, rules)
                  - reached(os.path.join(args.build, "reference.dat"), files, rules))
    with open(os.path.join(args.build, "plain_only.txt"), "w") as f:
        for point in only:
            f.write(" ".join(str(field) for field in point) + "\n")
    if failed:
        log(f"FAILED: {len(failed)} runs failed")
        return 1
    if only:
        log(f"FAILED: {len(only)} points are reached by the candidates alone "
            f"(list in {args.build}/plain_only.txt), first {only[0]}")
        return 1
    log(f"every point that the candidates reach is reached by the reference too, so "
        f"{', '.join(candidates)} may be listed in {os.path.basename(PLAIN_LIST)}")
    log("passed")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/h_cov")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--sim-flags", default="")
    parser.add_argument("--model-cache", help="folder that keeps the model's outputs per input")
    parser.add_argument("--vectors", help="unit-test vectors shared with the mutant runner, "
                        "vectors beside the build folder by default")
    parser.add_argument("--report-only", action="store_true",
                        help="report the merged data of the last run again")
    parser.add_argument("--only", nargs="*",
                        help="run only these units and top-level cases (the figures then fall short)")
    parser.add_argument("--cover-all", action="store_true",
                        help="run the plain-build cases with coverage too, and check that they "
                        "reach nothing the other runs miss")
    parser.add_argument("--check-plain", nargs="+", metavar="CASE",
                        help="check that these top-level cases reach nothing the other runs miss, "
                        "running only the runs that have no data from the present sources")
    parser.add_argument("--reference", nargs="*", default=[], metavar="RUN",
                        help="units and top-level cases to run for the check when their data is "
                        "missing or stale")
    parser.add_argument("--plain-flags", default="",
                        help="Verilator flags of the build without coverage, the coverage ones by "
                        "default")
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)
    args.sim_flags = args.sim_flags.split()
    if args.sim_flags and args.sim_flags[-1] == "--Mdir":
        args.sim_flags = args.sim_flags[:-1]
    args.sim_flags = args.sim_flags + ["--Mdir"]
    plain_flags = args.plain_flags.split() or list(args.sim_flags)
    if plain_flags[-1] != "--Mdir":
        plain_flags.append("--Mdir")
    args.stamp = source_stamp(args.sim_flags)
    args.vectors = os.path.abspath(args.vectors or os.path.join(os.path.dirname(args.build),
                                                                "vectors"))
    args.vector_stamp = unit_vectors.source_stamp()

    # Compile the top-level testbench with one job per worker, because every top-level case
    # waits for it while the unit runs keep the other workers busy
    top_flags = list(args.sim_flags)
    for flags in (top_flags, plain_flags):
        for i, flag in enumerate(flags[:-1]):
            if flag == "-j":
                flags[i + 1] = str(max(2, args.jobs))
    os.makedirs(os.path.join(args.build, "top"), exist_ok=True)
    os.makedirs(os.path.join(args.build, "plain"), exist_ok=True)
    files = [line.strip() for line in open(os.path.join(ROOT, "rtl", "pv_top.f")) if line.strip()]
    rules = read_exclusions(os.path.join(ROOT, "dv", "coverage", "exclusions.txt"))
    start = time.time()

    # Check the plain-build list against the case list
    plain = read_plain_cases()
    unknown = sorted(set(plain) - {run_top.case_name(case) for case in run_top.CASES})
    if unknown:
        log(f"FAILED: {PLAIN_LIST} names unknown cases: {', '.join(unknown)}")
        return 1
    if args.check_plain:
        return check_candidates(args, files, rules, args.check_plain, args.reference, top_flags,
                                plain)
    plain_run = [] if args.cover_all else [name for name in plain
                                           if not args.only or name in args.only]

    results = []
    processor = {}
    if not args.report_only:
        # Remove the merged data of an earlier run
        for name in ("merged.dat", "merged.info", "top.dat", "top.info", "rest.dat"):
            if os.path.exists(os.path.join(args.build, name)):
                os.remove(os.path.join(args.build, name))

        # Run the units and the top-level cases, each case in its own build
        units = sorted(name for name in os.listdir(os.path.join(ROOT, "dv", "unit"))
                       if not args.only or name in args.only)
        cases = [run_top.case_name(case) for case in run_top.CASES
                 if not args.only or run_top.case_name(case) in args.only]
        results, processor = run_tests(args, units,
                                       [name for name in cases if name not in plain_run],
                                       [name for name in cases if name in plain_run],
                                       top_flags, plain_flags)
        write_processor(args, processor, results)

        # Merge the data of every run, and of the top-level runs alone
        data = [entry[2] for entry in results if entry[2]]
        if not data:
            log("FAILED: no coverage data was written")
            return 1
        top_data = [entry[2] for entry in results if entry[2] and entry[0].startswith("top/")]
        log(f"merging {len(data)} data files")
        for prefix, sources in (("merged", data), ("top", top_data)):
            if not sources:
                continue
            merged = os.path.join(args.build, f"{prefix}.dat")
            subprocess.run(["verilator_coverage", "--write", merged] + sources, check=True,
                           stdout=subprocess.DEVNULL)
            subprocess.run(["verilator_coverage", "--write-info",
                            os.path.join(args.build, f"{prefix}.info"), merged], check=True,
                           stdout=subprocess.DEVNULL)
        subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.build, "annotate"),
                        os.path.join(args.build, "merged.dat")], check=True,
                       stdout=subprocess.DEVNULL)

    # Report the top-level runs alone, then every run
    if os.path.exists(os.path.join(args.build, "top.dat")):
        log("top-level runs alone, for information")
        report(args, files, rules, "top")
    log("every run")
    lh, lt, bh, bt = report(args, files, rules)
    report_cover_points(args)
    plain_ok = True
    if args.cover_all and not args.report_only and plain:
        plain_ok = check_plain_cases(args, files, rules, results, plain)
    elif plain_run:
        log(f"not measured, run in the plain build: {', '.join(plain_run)}")
    failed = [entry for entry in results if not entry[1]]
    for name, _, _, reason, _ in failed:
        log(f"run failed: {name}: {reason}")
    if results:
        log(f"{len(results) - len(failed)} of {len(results)} unit and top-level runs passed")
    line_pct, branch_pct = percent(lh, lt), percent(bh, bt)
    log(f"total {line_pct:.1f}% of lines and {branch_pct:.1f}% of branches, "
        f"{time.time() - start:.0f} s")
    if lt == 0 or bt == 0:
        log("FAILED: no RTL line or branch found in the data")
        return 1
    if failed:
        log(f"FAILED: {len(failed)} runs failed")
        return 1
    if line_pct < GOAL or branch_pct < GOAL:
        log(f"FAILED: below {GOAL:.0f}%")
        return 1
    if not plain_ok:
        log("FAILED: a plain-build case reaches points that no other run reaches")
        return 1
    log("passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
