"""Unit-test vectors shared by the coverage and mutant runners"""

import fcntl
import glob
import hashlib
import os
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

# Everything a gen.sh can read: its own folder and those of other units, the reference model,
# the register header and the RTL (the CABAC tables are compared with the committed package)
STAMP_SOURCES = ["dv/unit", "dv/model", "sw", "rtl"]
STAMP_SKIP = (".rst", ".md", ".pyc")


def hash_sources(digest, entries, skip):
    """Add the name and contents of every file under entries (folders or patterns) to digest"""
    paths = []
    for entry in entries:
        paths += [path for path in glob.glob(os.path.join(ROOT, entry)) if os.path.isfile(path)]
        for folder, dirs, names in os.walk(os.path.join(ROOT, entry)):
            dirs[:] = [name for name in dirs if name != "__pycache__"]
            paths += [os.path.join(folder, name) for name in names if not name.endswith(skip)]
    for path in sorted(paths):
        digest.update(os.path.relpath(path, ROOT).encode())
        with open(path, "rb") as handle:
            digest.update(hashlib.sha256(handle.read()).digest())
    return digest.hexdigest()[:32]


def source_stamp():
    """Hash of every file a generator can read, and of the Python that runs it"""
    return hash_sources(hashlib.sha256(sys.version.encode()), STAMP_SOURCES, STAMP_SKIP)


def measured(command, log):
    with open(log, "w") as out:
        process = subprocess.Popen(command, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT)
        _, status, usage = os.wait4(process.pid, 0)
    return os.waitstatus_to_exitcode(status), usage.ru_utime + usage.ru_stime


def vectors(script, name, out, cache, stamp, log):
    """Fill out with the vectors that script (a gen.sh) writes, generated once per stamp

    Returns whether gen.sh passed, its processor time (zero when the cache answered) and
    whether the cache answered. A lock per test makes a second runner wait for the first one
    instead of running gen.sh again.
    """
    script = str(script)
    out = str(out)
    os.makedirs(out, exist_ok=True)
    if not os.path.exists(script):
        return True, 0.0, False
    entry = os.path.join(cache, name)
    os.makedirs(cache, exist_ok=True)
    with open(entry + ".lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        stamp_path = os.path.join(entry, ".stamp")
        if os.path.exists(stamp_path) and open(stamp_path).read().strip() == stamp:
            shutil.copytree(entry, out, dirs_exist_ok=True, ignore=shutil.ignore_patterns(".stamp"))
            return True, 0.0, True

        # Generate into a scratch folder and keep it only when gen.sh passed
        scratch = entry + ".new"
        shutil.rmtree(scratch, ignore_errors=True)
        os.makedirs(scratch)
        status, processor = measured([script, scratch], log)
        if status != 0:
            shutil.rmtree(scratch, ignore_errors=True)
            return False, processor, False
        with open(os.path.join(scratch, ".stamp"), "w") as handle:
            handle.write(stamp + "\n")
        shutil.rmtree(entry, ignore_errors=True)
        os.rename(scratch, entry)
        shutil.copytree(entry, out, dirs_exist_ok=True, ignore=shutil.ignore_patterns(".stamp"))
        return True, processor, False
