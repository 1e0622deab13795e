#!/usr/bin/env python3
# Mutant runner
import argparse
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv"))

import unit_vectors  # noqa: E402

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]
MAX_WAIVERS = 2

# Same as SIM_FLAGS and the compiler cache settings of the Makefile, used when make does not
# pass its own
SIM_FLAGS = ("--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style "
             "--x-assign unique --x-initial unique -j 2 "
             "-MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1 "
             + ("-MAKEFLAGS OBJCACHE=ccache " if shutil.which("ccache") else "") + "--Mdir")
CCACHE_SETTINGS = {
    "CCACHE_DIR": str(ROOT / "build" / "ccache"),
    "CCACHE_BASEDIR": str(ROOT),
    "CCACHE_NOHASHDIR": "1",
    "CCACHE_SLOPPINESS": "pch_defines,time_macros,include_file_mtime,include_file_ctime",
}
# A testbench ends at its first failed check on +stop_on_error, which only this runner passes
SIM_PLUSARGS = ["+verilator+seed+1", "+verilator+rand+reset+2", "+stop_on_error"]

PASSED = ("killed", "equivalent", "waived")
print_lock = threading.Lock()
generated_processor = {}
build_processor = {}
simulation_processor = {}


def say(text):
    with print_lock:
        print(text, flush=True)


def read_tsv(path, columns):
    if not path.exists():
        return []
    lines = [line for line in path.read_text().splitlines() if line.strip() and not line.startswith("#")]
    return [dict(zip(columns, line.split("\t"))) for line in lines[1:]]


def test_dir(test):
    name = test.removeprefix("test-")
    for base in (ROOT / "dv" / "unit", HERE / "tests"):
        if (base / name / "files.f").exists():
            return name, base / name
    return name, None


def locate(row, root=ROOT):
    # Find the row's line, allowing it to have moved when exactly one line still matches
    path = root / row["file"]
    if not path.exists():
        return None, "file missing"
    lines = path.read_text().splitlines()
    number = int(row["line"])
    if 0 < number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number, ""
    matches = [i + 1 for i, line in enumerate(lines) if line.strip() == row["old"]]
    if len(matches) == 1:
        return matches[0], f"moved to line {matches[0]}"
    return None, "old text not found" if not matches else "old text not unique"


def copy_rtl(workdir, row=None):
    rtl = workdir / "rtl"
    shutil.copytree(ROOT / "rtl", rtl)
    if row is None:
        return None

    # Locate the line again in the copy, because rtl/ can change while rows wait
    number, note = locate(row, workdir)
    if number is None:
        return note
    path = workdir / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    line = lines[number - 1]
    indent = line[:len(line) - len(line.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return None


def write_file_list(workdir, directory):
    # Name the copy relative to the run folder, where Verilator runs. The generated code then
    # carries the same file names in every run, so an unchanged module hits the compiler cache.
    entries = []
    for line in (directory / "files.f").read_text().splitlines():
        entry = line.strip()
        if not entry or entry.startswith("//") or entry.startswith("#"):
            continue
        for prefix in ("", "+incdir+"):
            if entry.startswith(prefix + "rtl/") or entry == prefix + "rtl":
                break
        else:
            if not entry.startswith(("-", "+", "/")):
                entry = str(ROOT / entry)
        entries.append(entry)
    (workdir / "files.f").write_text("\n".join(entries) + "\n")


def source_bytes(directory):
    # Size of the sources a test builds, which stands in for its build time
    total = 0
    for line in (directory / "files.f").read_text().splitlines():
        entry = ROOT / line.strip()
        if line.strip() and entry.is_file():
            total += entry.stat().st_size
    return total


def run_logged(command, cwd, log, timeout=None):
    # Run in its own process group so that a time-out stops the whole tree, and return the
    # processor time of the tree as well
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        deadline = None if timeout is None else time.time() + timeout
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                process.returncode = os.waitstatus_to_exitcode(status)
                return process.returncode, False, usage.ru_utime + usage.ru_stime
            if deadline is not None and time.time() > deadline:
                os.killpg(process.pid, signal.SIGKILL)
                _, _, usage = os.wait4(process.pid, 0)
                process.returncode = -signal.SIGKILL
                return None, True, usage.ru_utime + usage.ru_stime
            time.sleep(0.2)


def verdict(log):
    text = log.read_text(errors="replace") if log.exists() else ""
    lines = text.splitlines()
    for line in lines:
        if line.startswith("TEST FAILED"):
            return "killed", line.strip()
    if any(line.startswith("TEST PASSED") for line in lines):
        return "survived", ""
    for line in reversed(lines):
        if re.search(r"%Error|Assertion failed|%Fatal|Segmentation", line):
            return "killed", line.strip()
    return "killed", (lines[-1].strip() if lines else "no output")


def run_job(job, args, flags):
    workdir = job["workdir"]
    start = time.time()
    if workdir.exists():
        shutil.rmtree(workdir)
    workdir.mkdir(parents=True)

    # Prepare the copy, the vectors and the file list
    lost = copy_rtl(workdir, job.get("row"))
    if lost:
        return "gone", lost, time.time() - start, 0.0
    generated = args.build / "gen" / job["test"]
    if generated.exists():
        shutil.copytree(generated, workdir, dirs_exist_ok=True)
    write_file_list(workdir, job["directory"])

    # Build
    command = ["verilator"] + flags + [str(workdir / "obj"), "-f", str(workdir / "files.f"),
                                       "--top-module", f"tb_{job['test']}", "-o", "sim"]
    status, _, processor = run_logged(command, workdir, workdir / "build.log")
    build_processor[job["id"]] = processor
    if status != 0:
        return "not built", "verilator failed, see build.log", time.time() - start, processor

    # Run
    command = [str(workdir / "obj" / "sim")] + SIM_PLUSARGS + [f"+builddir={workdir}", f"+srcdir={ROOT}"]
    status, timed_out, seconds = run_logged(command, workdir, workdir / "run.log", args.timeout)
    simulation_processor[job["id"]] = seconds
    processor += seconds
    if not args.keep:
        shutil.rmtree(workdir / "obj", ignore_errors=True)
        shutil.rmtree(workdir / "rtl", ignore_errors=True)
    if timed_out:
        return "timeout", f"no end within {args.timeout} s", time.time() - start, processor
    result, detail = verdict(workdir / "run.log")
    return result, detail, time.time() - start, processor


def run_proof(job, args):
    # Prove the copy equivalent to rtl/ with the row's own eqy script
    workdir = job["workdir"]
    start = time.time()
    if workdir.exists():
        shutil.rmtree(workdir)
    workdir.mkdir(parents=True)
    lost = copy_rtl(workdir, job["row"])
    if lost:
        return "gone", lost, time.time() - start, 0.0
    script = (HERE / "proofs" / f"{job['id']}.eqy").read_text()
    script = script.replace("{gold}", str(ROOT / "rtl")).replace("{gate}", str(workdir / "rtl"))
    (workdir / "proof.eqy").write_text(script)
    command = ["eqy", "-f", "-j", str(args.build_jobs), "proof.eqy"]
    status, timed_out, processor = run_logged(command, workdir, workdir / "proof.log",
                                              args.proof_timeout)
    if not args.keep:
        shutil.rmtree(workdir / "rtl", ignore_errors=True)
        shutil.rmtree(workdir / "proof", ignore_errors=True)
    if timed_out:
        return "not proved", f"eqy ran past {args.proof_timeout} s", time.time() - start, processor
    if status != 0:
        return "not proved", "eqy found no proof, see proof.log", time.time() - start, processor
    return "equivalent", "eqy proved the copy equivalent", time.time() - start, processor


def generate(test, directory, args, stamp):
    # Take the vectors from the shared folder when the coverage runner already made them
    out = args.build / "gen" / test
    if out.exists():
        shutil.rmtree(out)
    out.mkdir(parents=True)
    script = directory / "gen.sh"
    if not script.exists():
        return True
    say(f"mutants: vectors for test-{test}")
    passed, processor, reused = unit_vectors.vectors(script, test, out, args.vectors, stamp,
                                                     args.build / f"gen-{test}.log")
    generated_processor[test] = processor
    if reused:
        say(f"mutants: vectors for test-{test} taken from {args.vectors}")
    return passed


def select(rows, args):
    chosen = rows
    if args.units_file:
        units = {line.split("#")[0].strip() for line in args.units_file.read_text().splitlines()}
        units.discard("")
        chosen = [r for r in chosen if r["unit"] in units]
    if args.unit:
        chosen = [r for r in chosen if r["unit"] in args.unit]
    if args.id:
        wanted = {part.strip() for part in args.id.split(",")}
        chosen = [r for r in chosen if r["id"] in wanted]
    return chosen


def main():
    parser = argparse.ArgumentParser(description="Apply each mutant to a copy of rtl/ and run its test")
    parser.add_argument("--table", type=Path, default=HERE / "mutants.tsv")
    parser.add_argument("--units-file", type=Path, help="run only the units listed in this file")
    parser.add_argument("--unit", action="append", help="run only this unit (repeatable)")
    parser.add_argument("--id", help="run only these ids, comma separated")
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "mutants")
    parser.add_argument("--vectors", type=Path,
                        help="unit-test vectors shared with the coverage runner, "
                        "vectors beside the build folder by default")
    parser.add_argument("-j", "--jobs", type=int, default=0, help="parallel runs (default nproc / build jobs)")
    parser.add_argument("--build-jobs", type=int, default=2, help="verilator jobs per build")
    parser.add_argument("--timeout", type=int, default=300, help="wall-clock limit of one simulation, s")
    parser.add_argument("--proof-timeout", type=int, default=1200, help="wall-clock limit of one eqy run, s")
    parser.add_argument("--sim-flags", default=SIM_FLAGS, help="verilator flags ending in --Mdir")
    parser.add_argument("--no-baseline", action="store_true", help="skip the unmutated run of each test")
    parser.add_argument("--keep", action="store_true", help="keep the copies and objects")
    args = parser.parse_args()
    for name, value in CCACHE_SETTINGS.items():
        os.environ.setdefault(name, value)
    args.build = args.build.resolve()
    args.build.mkdir(parents=True, exist_ok=True)
    args.vectors = (args.vectors or args.build.parent / "vectors").resolve()
    jobs = args.jobs or max(1, (os.cpu_count() or 1) // args.build_jobs)
    began = time.time()

    # Use the Makefile flags with this runner's job count
    flags = shlex.split(args.sim_flags)
    for i, flag in enumerate(flags[:-1]):
        if flag == "-j":
            flags[i + 1] = str(args.build_jobs)
    if flags[-1] == "--Mdir":
        flags.pop()

    # Compile every generated file on its own, because with the files grouped one changed line
    # recompiles half of the model and misses the compiler cache
    flags += ["--output-groups", "0", "--Mdir"]

    # Read the table and the waivers
    rows = read_tsv(args.table, COLUMNS)
    waivers = {w["id"]: w["reason"] for w in read_tsv(HERE / "waivers.tsv", ["id", "reason"])}
    if not rows:
        sys.exit(f"mutants: no rows in {args.table}")
    ids = [row["id"] for row in rows]
    repeated = sorted({number for number in ids if ids.count(number) > 1}, key=int)
    if repeated:
        sys.exit(f"mutants: row ids {', '.join(repeated)} appear more than once in {args.table}")
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"mutants: {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
    rows = select(rows, args)
    if not rows:
        sys.exit("mutants: the selection holds no rows")
    say(f"mutants: {len(rows)} rows, {jobs} parallel runs of {args.build_jobs} build jobs each")

    # Find each line and its test
    results = {}
    jobs_list = []
    tests = {}
    for row in rows:
        name, directory = test_dir(row["test"])
        number, note = locate(row)
        if row["test"] == "eqy":
            if not (HERE / "proofs" / f"{row['id']}.eqy").exists():
                results[row["id"]] = ("no test", f"proofs/{row['id']}.eqy not found", 0.0)
            elif number is None:
                results[row["id"]] = ("gone", note, 0.0)
            else:
                if note:
                    say(f"mutants: row {row['id']} {note}")
                jobs_list.append({"row": row, "number": number, "test": "eqy", "proof": True,
                                  "workdir": args.build / row["id"], "id": row["id"]})
            continue
        if directory is None:
            results[row["id"]] = ("no test", f"{row['test']} not found", 0.0)
            continue
        if number is None:
            results[row["id"]] = ("gone", note, 0.0)
            continue
        if note:
            say(f"mutants: row {row['id']} {note}")
        tests[name] = directory
        jobs_list.append({"row": row, "number": number, "test": name, "directory": directory,
                          "workdir": args.build / row["id"], "id": row["id"]})

    # Generate vectors once per test
    broken = set()
    stamp = unit_vectors.source_stamp()
    for name, directory in sorted(tests.items()):
        if not generate(name, directory, args, stamp):
            broken.add(name)
            say(f"mutants: gen.sh of test-{name} failed")
    if not args.no_baseline:
        baseline = [{"test": name, "directory": directory, "workdir": args.build / f"base-{name}",
                     "id": f"base-{name}"} for name, directory in sorted(tests.items()) if name not in broken]
        jobs_list = baseline + jobs_list

    # Start the proofs first because they take longest, then the tests with the most source
    cost = {name: source_bytes(directory) for name, directory in tests.items()}
    jobs_list.sort(key=lambda job: (not job.get("proof"), -cost.get(job["test"], 0)))

    # Run baselines and mutants in one pool. The rows of a test start once its baseline has
    # been built, so that they find the unchanged objects in the compiler cache.
    done = 0
    baseline_results = {}
    processor = {}
    waiting = {}
    runnable = []
    for job in jobs_list:
        if job["test"] in broken:
            results[job["id"]] = ("no vectors", f"gen.sh of test-{job['test']} failed", 0.0)
        elif "row" in job and not job.get("proof") and not args.no_baseline:
            waiting.setdefault(job["test"], []).append(job)
        else:
            runnable.append(job)
    total = len(runnable) + sum(len(rows) for rows in waiting.values())
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {}

        def submit(job):
            if job.get("proof"):
                futures[pool.submit(run_proof, job, args)] = job
            else:
                futures[pool.submit(run_job, job, args, flags)] = job

        for job in runnable:
            submit(job)
        while futures:
            future = next(as_completed(futures))
            job = futures.pop(future)
            try:
                result, detail, seconds, used = future.result()
            except Exception as error:  # a runner fault must not read as a kill
                result, detail, seconds, used = "error", str(error), 0.0, 0.0
            done += 1
            processor[job["id"]] = used
            if "row" in job:
                results[job["id"]] = (result, detail, seconds)
                label = f"row {job['id']} {job['row']['unit']} {job['row']['file']}:{job['number']}"
            else:
                baseline_results[job["test"]] = result
                label = f"baseline test-{job['test']}"
                for row_job in waiting.pop(job["test"], []):
                    submit(row_job)
            split = ""
            if job["id"] in simulation_processor:
                split = (f", build {build_processor[job['id']]:.0f} s, "
                         f"simulation {simulation_processor[job['id']]:.1f} s")
            say(f"mutants: [{done}/{total}] {label} {result} ({seconds:.0f} s, processor {used:.0f} s"
                f"{split}) {detail}")

    # A kill only counts when the unmutated test passes
    for job in jobs_list:
        if "row" not in job or args.no_baseline or job.get("proof"):
            continue
        if baseline_results.get(job["test"]) != "survived" and results[job["id"]][0] == "killed":
            results[job["id"]] = ("no baseline", f"test-{job['test']} fails without the mutant",
                                  results[job["id"]][2])
    for row in rows:
        if results[row["id"]][0] == "survived" and row["id"] in waivers:
            results[row["id"]] = ("waived", waivers[row["id"]], results[row["id"]][2])

    # Survivors listed in the known-issues list are reported, not failed
    known = {}
    known_path = HERE.parent / "known_failures.txt"
    if known_path.exists():
        for line in known_path.read_text().splitlines():
            fields = [field.strip() for field in line.split(" | ", 2)]
            if (len(fields) == 3 and fields[0].startswith("mutants/")
                    and re.fullmatch(fields[1], "survived")):
                known[fields[0].split("/", 1)[1]] = fields[2]
    for row in rows:
        if results[row["id"]][0] == "survived" and row["id"] in known:
            results[row["id"]] = ("known survivor", known[row["id"]], results[row["id"]][2])

    # Summarize
    report = args.build / "results.tsv"
    with open(report, "w") as handle:
        handle.write("\t".join(COLUMNS + ["result", "detail", "seconds", "build_processor",
                                           "simulation_processor"]) + "\n")
        for row in rows:
            result, detail, seconds = results[row["id"]]
            times = [f"{build_processor.get(row['id'], 0.0):.1f}",
                     f"{simulation_processor.get(row['id'], 0.0):.1f}"]
            handle.write("\t".join([row[c] for c in COLUMNS] + [result, detail, f"{seconds:.0f}"] + times)
                         + "\n")
    say("")
    say(f"{'id':>4} {'unit':9} {'class':8} {'operator':18} result")
    for row in sorted(rows, key=lambda r: int(r["id"])):
        result, detail, _ = results[row["id"]]
        say(f"{row['id']:>4} {row['unit']:9} {row['class']:8} {row['operator']:18} {result}")
    passed = sum(1 for r in rows if results[r["id"]][0] in PASSED)
    listed = [r["id"] for r in rows if results[r["id"]][0] == "known survivor"]
    failed = len(rows) - passed - len(listed)
    say(f"mutants: survivors listed in the known-issues list: {', '.join(listed) if listed else 'none'}")
    survivors = [r["id"] for r in rows if results[r["id"]][0] == "survived"]
    say(f"mutants: survivors: {', '.join(survivors) if survivors else 'none'}")
    say(f"mutants: results in {report}, wall time {time.time() - began:.0f} s, processor time "
        f"{sum(processor.values()) + sum(generated_processor.values()):.0f} s")
    say(f"mutants: processor time of the vectors {sum(generated_processor.values()):.0f} s, "
        f"of the builds {sum(build_processor.values()):.0f} s, "
        f"of the simulations {sum(simulation_processor.values()):.0f} s")
    say(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
